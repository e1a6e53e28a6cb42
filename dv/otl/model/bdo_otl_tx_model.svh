// TRANSMIT LANE MODEL
//
// Takes the word the transmitter receives for each slot, in slot order, and
// returns the lane_tx word expected for that slot:
//
//   take(present, data, sof)   present clear for a slot whose word is missing
//
// Words before the first sof are dropped. The frame count and the LLM start at
// that sof, a sof that is not 408 words after the previous one restarts them
// with the next LLM, and a missing word is striped as all-ones. Each slot
// drains, at the lane position its word fills, the block row before the one
// filling. That row must hold all eight words, else the slot gets all-zero
// lane words, as in the first row after reset and after a sof that cut a row
// short.

typedef struct {
  bit                        check;  // always set, every lane_tx word is defined
  phy_data_t [PHY_LANES-1:0] data;
  longint                    tag;  // lane word index of the drained words, or NEVER
} tx_expect_t;

class bdo_otl_tx_model extends bdo_otl_rx_source;
  bit                llm_insert = 1;
  bit                started;
  longint            frame;
  int                index;  // word of the frame, 0 to 407
  lane_row_t         filling  [BLOCK_WORDS];
  lane_row_t         previous [BLOCK_WORDS];
  bit                have_previous;
  bit                row_cut;  // the row before was cut short by a misplaced sof
  longint            previous_tag;  // lane word index of previous[0]
  int                sof_errors;
  int                missing_words;
  int                cut_row_slots;  // slots given all-zero words by a cut row
  word_t             striped  [longint];  // frame * 408 + word, as striped
  int                keep_frames = 16;

  function void reset();
    started = 0;
    frame = 0;
    index = 0;
    have_previous = 0;
    row_cut = 0;
    sof_errors = 0;
    missing_words = 0;
    cut_row_slots = 0;
    striped.delete();
  endfunction

  function new();
    reset();
  endfunction

  function tx_expect_t take(input bit present, input word_t data, input bit sof);
    tx_expect_t expected;
    int         position;
    int         llm;
    expected.check = 1;
    expected.data  = '0;
    expected.tag   = NEVER;
    if (!present) begin
      data = '1;
      sof  = 0;
      missing_words++;
    end

    if (!started) begin
      if (!sof) return expected;
      started = 1;
      frame   = 0;
      index   = 0;
    end else if (sof && index != 0) begin
      // A sof on a row boundary leaves the row before it whole
      sof_errors++;
      if (index % ROW_OTU_WORDS != 0) begin
        have_previous = 0;
        row_cut = 1;
      end
      frame++;
      index = 0;
    end

    llm = int'(frame % LLM_COUNT);
    if (index == 0 && llm_insert) data[WORD_BITS-1-8*FAS_LLM_BYTE-:8] = 8'(llm);
    striped[frame*FRAME_WORDS+index] = data;
    if (striped.exists((frame - keep_frames) * FRAME_WORDS + index))
      striped.delete((frame - keep_frames) * FRAME_WORDS + index);

    // Stripe the five chunks
    position = index % ROW_OTU_WORDS;
    for (int i = 0; i < OTU_WORD_CHUNKS; i++) begin
      int     chunk = OTU_WORD_CHUNKS * index + i;
      chunk_t value = chunk_of_word(data, i);
      for (int w = 0; w < CHUNK_WORDS; w++)
        filling[CHUNK_WORDS*(chunk%2)+w][lane_of_chunk(chunk, llm)] = lane_word_of_chunk(value, w);
    end

    // Drain at the same lane position
    if (have_previous) begin
      expected.data = phy_words_of_row(previous[position]);
      expected.tag  = previous_tag + longint'(position);
    end else if (row_cut) cut_row_slots++;

    index++;
    if (index % ROW_OTU_WORDS == 0) begin
      previous = filling;
      have_previous = 1;
      row_cut = 0;
      previous_tag = frame * FRAME_LANE_WORDS + longint'(index - ROW_OTU_WORDS);
    end
    if (index == FRAME_WORDS) begin
      index = 0;
      frame++;
    end
    return expected;
  endfunction

  // RECEIVE SOURCE IN LOOPBACK
  virtual function word_t sent_word(input longint frame, input int index);
    longint key = frame * FRAME_WORDS + index;
    return striped.exists(key) ? striped[key] : '0;
  endfunction

  virtual function int frame_llm(input longint frame);
    return int'(frame % LLM_COUNT);
  endfunction

  virtual function void frame_window(output longint first, output longint last);
    last  = frame;
    first = (frame > keep_frames - 2) ? frame - keep_frames + 2 : 0;
  endfunction
endclass
