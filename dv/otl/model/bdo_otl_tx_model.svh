// TRANSMIT LANE MODEL
//
// Takes the word the transmitter receives for each slot, in slot order, and
// returns the lane_tx word expected for that slot:
//
//   take(present, data, sof)   present clear for a slot whose word is missing
//
// A slot dropped at a latency decrease has no word and no lane_tx word, and is
// never given to the model, so the frame it belonged to ends short and the
// next sof is a misplaced one.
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

// TRANSMIT LATENCY TAKE POINT
//
// Follows one latency register through its take points: TX_LATENCY of the OTL
// transmitter, or CLIENT_LATENCY of the framer and the client that answers it.
// Once per cycle the caller runs take(), then launch() for a slot of that
// cycle, then due() for the word due in it. A written value is taken in the
// first cycle from its write in which no earlier slot awaits its word, or in
// which a slot is word 0 of a frame. On a decrease, every slot launched before
// whose word would be due in or after the take cycle plus the new latency is
// dropped, latest first.

typedef struct {
  longint cycle;
  longint due;
  int     latency;
  longint ordinal;  // slots launched since reset before this one
} tx_slot_t;

typedef struct {
  longint cycle;
  int     from;
  int     to;
  bit     word_zero;  // taken at a word-0 slot rather than with no slot awaiting
  int     drops;
} tx_take_t;

class bdo_otl_tx_take;
  int       written;  // the register
  int       in_use;
  longint   launched;
  tx_slot_t awaiting  [$];
  tx_slot_t dropped   [$];  // dropped by the take of the last cycle
  tx_take_t takes     [$];
  int       drops;

  // Word of each slot, for the word-0 case
  bit       word_known;
  longint   word_base;  // ordinal of a slot counted as word 0

  // Slot of the current cycle, for the sof hazard below
  longint   slot_cycle = -1;
  bit       slot_word_zero;
  bit       word_decides;  // a pending take in the current cycle hangs on the word of its slot

  function void reset(input int latency = 0);
    written = latency;
    in_use = latency;
    launched = 0;
    awaiting.delete();
    dropped.delete();
    takes.delete();
    drops = 0;
    word_known = 0;
    word_base = 0;
    slot_cycle = -1;
    word_decides = 0;
  endfunction

  function new(input int latency = 0);
    reset(latency);
  endfunction

  // The word count runs from reset, as the framer's transmit counters do
  function void count_from_reset();
    word_known = 1;
    word_base  = 0;
  endfunction

  function bit next_is_word_zero();
    return word_known && (launched - word_base) % FRAME_WORDS == 0;
  endfunction

  function bit pending();
    return written != in_use;
  endfunction

  function bit take(input longint cycle, input bit slot, input bit word_zero);
    tx_take_t record;
    dropped.delete();
    word_decides = pending() && awaiting.size() != 0;
    if (!pending()) return 0;
    if (awaiting.size() != 0 && !(slot && word_zero)) return 0;
    record = '{cycle: cycle, from: in_use, to: written, word_zero: awaiting.size() != 0, drops: 0};
    while (awaiting.size() > 0 && awaiting[$].due >= cycle + longint'(written))
      dropped.push_front(awaiting.pop_back());
    record.drops = dropped.size();
    drops += dropped.size();
    takes.push_back(record);
    in_use = written;
    return 1;
  endfunction

  function tx_slot_t launch(input longint cycle);
    tx_slot_t slot = '{cycle: cycle, due: cycle + longint'(in_use), latency: in_use,
                       ordinal: launched};
    slot_cycle = cycle;
    slot_word_zero = next_is_word_zero();
    launched++;
    awaiting.push_back(slot);
    return slot;
  endfunction

  function bit due(input longint cycle, output tx_slot_t slot);
    if (awaiting.size() == 0 || awaiting[0].due != cycle) return 0;
    slot = awaiting.pop_front();
    return 1;
  endfunction

  // A sof taken with the word of a slot restarts the word count at that slot.
  // The rule does not say whether a sof taken in the cycle of a slot already
  // counts for that slot, so the call returns 0 when the two readings would
  // decide a pending take differently, and the stimulus must avoid it.
  function bit sof_taken(input longint cycle, input longint ordinal);
    bit earlier_reading = slot_word_zero;
    word_known = 1;
    word_base  = ordinal;
    if (slot_cycle != cycle || !word_decides) return 1;
    return earlier_reading == ((launched - 1 - word_base) % FRAME_WORDS == 0);
  endfunction
endclass
