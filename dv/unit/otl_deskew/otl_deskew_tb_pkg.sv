// Far-end OTL4.4 lane source and gap patterns for the reorder and deskew testbench.

package otl_deskew_tb_pkg;
  import bdo_otl_pkg::*;

  localparam int FRAME_WORDS = 408;  // 320-bit words per OTU4 frame
  localparam int WORD_PIECES = 20;  // 16-bit pieces of a 320-bit word
  localparam int LANE_FRAME_SHARE = FRAME_WORDS;  // lane words of one lane per frame
  localparam int ROW_LANE_WORDS = BLOCK_WORDS;  // lane words of one lane per block row
  localparam real NOMINAL_RATE = 408.0 / 467.0;  // lane words per cycle
  localparam real FAST_RATE = NOMINAL_RATE * 1.0001;

  typedef enum int {
    GAP_SHARED,  // one pattern for every physical lane, no gap difference
    GAP_JITTER,  // each physical lane holds back up to JITTER_WORDS words on its own
    GAP_BACK_TO_BACK
  } gap_e;

  localparam int JITTER_WORDS = 7;  // words a lane may owe, so two lanes differ by at most 16

  // FAR-END STREAM
  // Frame n (counted from 0, LLM n mod 240) is regenerated piece by piece. Word 0
  // starts with the FAS, and its sixth byte is the LLM.
  function automatic logic [15:0] piece(input int frame, input int word, input int index);
    int unsigned mix;
    if (word == 0 && index == 0) return 16'hF6F6;
    if (word == 0 && index == 1) return 16'hF628;
    if (word == 0 && index == 2) return {8'h28, 8'(frame % LLM_COUNT)};
    mix = 32'(frame) * 32'd2654435761 + 32'(word) * 32'd40503 + 32'(index) * 32'd9973 + 32'd17;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B3C6D;
    mix = mix ^ (mix >> 12);
    mix = mix * 32'h297A2D39;
    mix = mix ^ (mix >> 15);
    return mix[15:0];
  endfunction

  function automatic bdo_pkg::word_t frame_word(input int frame, input int word);
    bdo_pkg::word_t data;
    for (int index = 0; index < WORD_PIECES; index++) begin
      data[bdo_pkg::WORD_BITS-1-16*index-:16] = piece(frame, word, index);
    end
    return data;
  endfunction

  // Lane word i of logical lane l: frame i div 408, block row b and word j of
  // the lane's block in that row, which is block 20b + ((l - n) mod 20).
  function automatic lane_word_t lane_word(input int lane, input int index);
    int frame;
    int in_frame;
    int row;
    int word;
    int block;
    int byte_offset;
    lane_word_t result;
    frame            = index / LANE_FRAME_SHARE;
    in_frame         = int'(index % LANE_FRAME_SHARE);
    row              = in_frame / ROW_LANE_WORDS;
    word             = in_frame % ROW_LANE_WORDS;
    block            = OTL_LANES * row + int'((lane - frame % OTL_LANES + OTL_LANES) % OTL_LANES);
    byte_offset      = BLOCK_BYTES * block + 2 * word;
    result           = '0;
    result.valid     = 1'b1;
    result.data      = piece(frame, byte_offset / 40, (byte_offset % 40) / 2);
    result.word      = block_word_t'(word);
    result.block_row = block_row_t'(row);
    result.frame     = llm_t'(frame % LLM_COUNT);
    return result;
  endfunction

  // The last lane word that 320-bit word r of frame n needs from chunk c of it
  function automatic void chunk_source(input int frame, input int word, input int chunk,
                                       output int lane, output int index);
    int c;
    int block;
    int half;
    c = OTU_WORD_CHUNKS * word + chunk;
    block = c / 2;
    half = c % 2;
    lane = int'((block + frame) % OTL_LANES);
    index = frame * LANE_FRAME_SHARE + ROW_LANE_WORDS * (block / OTL_LANES) + CHUNK_WORDS * half
        + CHUNK_WORDS - 1;
  endfunction

  // GAP PATTERNS
  // A physical lane is owed credit at the line rate and delivers a word when
  // it has one. Under jitter it may hold back while it owes fewer words than
  // the limit, so over any interval two lanes differ by at most twice that.
  class gap_source;
    gap_e mode;
    real  rate;
    real  credit;
    int   hold_percent;
    int   stop_cycles;
    int   hold_cycles;  // words held back are owed and then sent back to back
    int   skip_words;  // words the lane drops, so it falls behind for good

    function new(gap_e mode, real rate);
      this.mode         = mode;
      this.rate         = rate;
      this.credit       = 0.0;
      this.hold_percent = 60;
      this.stop_cycles  = 0;
      this.hold_cycles  = 0;
      this.skip_words   = 0;
    endfunction

    function automatic bit next(input bit shared_slot);
      bit send = slot(shared_slot);
      if (send && skip_words > 0) begin
        skip_words--;
        return 1'b0;
      end
      return send;
    endfunction

    function automatic bit slot(input bit shared_slot);
      if (stop_cycles > 0) begin
        stop_cycles--;
        return 1'b0;
      end
      if (hold_cycles > 0) begin
        hold_cycles--;
        credit += rate;
        return 1'b0;
      end
      case (mode)
        GAP_BACK_TO_BACK: return 1'b1;
        GAP_SHARED: return shared_slot;
        default: begin
          credit += rate;
          if (credit < 1.0) return 1'b0;
          if (credit < real'(JITTER_WORDS) && $urandom_range(99, 0) < hold_percent) return 1'b0;
          credit -= 1.0;
          return 1'b1;
        end
      endcase
    endfunction
  endclass

endpackage
