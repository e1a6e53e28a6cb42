// OTU4 STREAM
// Frame n of a stream is fixed by the seed, so any word can be built again for
// checking. Chunk 0 carries the FAS with OA2 in byte 5 and the MFAS scrambled
// with 0xFF, as the FEC encoder leaves them. The rest is pseudo-random.

class bdo_otl_stream;
  logic [63:0] seed;
  mfas_t       mfas_first;  // MFAS of frame 0

  function new(input logic [63:0] seed);
    this.seed = seed;
    mfas_first = mfas_t'(mix64(seed));
  endfunction

  function mfas_t mfas_of(input longint frame);
    return mfas_t'(longint'(mfas_first) + frame);
  endfunction

  function chunk_t chunk(input longint frame, input int index);
    chunk_t value = mix64(seed ^ mix64(64'(frame * FRAME_CHUNKS + longint'(index))));
    if (index == 0)
      value = {FAS_OA1, FAS_OA1, FAS_OA1, FAS_OA2, FAS_OA2, FAS_OA2, mfas_of(frame) ^ MFAS_KEY,
               value[7:0]};
    return value;
  endfunction

  function word_t word(input longint frame, input int index);
    word_t value;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++)
      value[WORD_BITS-1-CHUNK_BITS*i-:CHUNK_BITS] = chunk(frame, OTU_WORD_CHUNKS * index + i);
    return value;
  endfunction
endclass

// Source of the words the receive scoreboard expects: the far end in normal
// tests and the transmit model in loopback.
virtual class bdo_otl_rx_source;
  // Word as sent on the lanes, the LLM included
  pure virtual function word_t sent_word(input longint frame, input int index);
  pure virtual function int frame_llm(input longint frame);
  // Frames whose words can still be asked for
  pure virtual function void frame_window(output longint first, output longint last);
endclass
