// Far-end logical lane source and lane reference model for the receive lane testbench.

package otl_rx_lane_tb_pkg;

  // LANE FORMAT
  localparam int LANE_FRAME_BYTES = 16320;
  localparam int LANE_FRAME_WORDS = LANE_FRAME_BYTES / 2;
  localparam longint LANE_FRAME_BITS = 8 * LANE_FRAME_BYTES;
  localparam int FRAME_LANE_BYTES = 816;  // one OTU4 frame's share of a lane
  localparam int BLOCK_BYTES = 16;
  localparam int FRAME_ROWS = 51;
  localparam int FRAMES_PER_LANE_FRAME = 20;
  localparam int LLM_COUNT = 240;
  localparam int LANES = 20;
  localparam int BAD_LIMIT = 5;
  localparam int LLM_BYTE = 5;
  localparam int MFAS_BYTE = 6;
  localparam bit [7:0] OA1 = 8'hF6;
  localparam bit [7:0] OA2 = 8'h28;
  localparam bit [31:0] SEARCH = {OA1, OA1, OA2, OA2};
  localparam bit [23:0] CHECK = {OA1, OA2, OA2};

  // FAR-END LOGICAL LANE
  // One logical lane as the far end sends it: lane frame k carries LLM
  // llm_base + 20 k (mod 240) and MFAS mfas_base + 20 k (mod 256), and the rest
  // of every byte is payload. Byte edits and LLM or MFAS overrides are keyed by
  // lane frame. The receive position sees the lane from lane bit start_bit on,
  // and a slip moves the rest of the lane by one bit.
  class lane_source;
    int number;
    int llm_base;
    int mfas_base;
    longint start_bit;
    longint delivered;  // bits sent to the receive position
    longint slip_at;  // delivered bit from which the slip applies
    int slip;  // +1 drops a bit, -1 repeats one
    bit [7:0] fas_mask[longint];  // lane frame to XOR mask of lane frame byte 3
    bit [7:0] search_mask[longint];  // lane frame to XOR mask of lane frame byte 1
    int llm_value[longint];
    int mfas_value[longint];
    int llm_step_from;  // lane frame from which llm_step_base replaces llm_base
    int llm_step_base;
    longint fake_at;  // lane byte of a planted OA1 OA1 OA2 OA2, or -1

    function new(int number, int llm_frame, int mfas_base, longint start_bit);
      this.number = number;
      this.llm_base = (number + FRAMES_PER_LANE_FRAME * llm_frame) % LLM_COUNT;
      this.mfas_base = mfas_base;
      this.start_bit = start_bit;
      this.delivered = 0;
      this.slip_at = -1;
      this.slip = 0;
      this.llm_step_from = -1;
      this.llm_step_base = 0;
      this.fake_at = -1;
    endfunction

    function int clean_llm(longint lane_frame);
      longint frames = longint'(FRAMES_PER_LANE_FRAME) * lane_frame;
      if (llm_step_from >= 0 && lane_frame >= llm_step_from) begin
        return int'((llm_step_base + frames) % LLM_COUNT);
      end
      return int'((llm_base + frames) % LLM_COUNT);
    endfunction

    function int sent_llm(longint lane_frame);
      if (llm_value.exists(lane_frame)) return llm_value[lane_frame];
      return clean_llm(lane_frame);
    endfunction

    function int sent_mfas(longint lane_frame);
      if (mfas_value.exists(lane_frame)) return mfas_value[lane_frame];
      return int'((mfas_base + longint'(FRAMES_PER_LANE_FRAME) * lane_frame) % 256);
    endfunction

    function bit [7:0] payload(longint index);
      bit [63:0] mixed = 64'(index) * 64'h9E37_79B9_7F4A_7C15;
      mixed = mixed ^ 64'(number) * 64'hBF58_476D_1CE4_E5B9;
      mixed = mixed ^ (mixed >> 29);
      return mixed[47:40];
    endfunction

    // Byte index of the lane, counted from the first byte of lane frame 0
    function bit [7:0] lane_byte(longint index);
      longint lane_frame = index / LANE_FRAME_BYTES;
      int offset = int'(index % LANE_FRAME_BYTES);
      bit [7:0] value;
      if (fake_at >= 0 && index >= fake_at && index < fake_at + 4) begin
        return SEARCH[31-8*int'(index-fake_at)-:8];
      end
      case (offset)
        0, 1, 2: value = OA1;
        3, 4: value = OA2;
        LLM_BYTE: value = 8'(sent_llm(lane_frame));
        MFAS_BYTE: value = 8'(sent_mfas(lane_frame)) ^ 8'hFF;
        default: value = payload(index);
      endcase
      if (offset == 1 && search_mask.exists(lane_frame)) value ^= search_mask[lane_frame];
      if (offset == 3 && fas_mask.exists(lane_frame)) value ^= fas_mask[lane_frame];
      return value;
    endfunction

    function longint lane_bit_of(longint delivered_bit);
      if (slip_at >= 0 && delivered_bit >= slip_at) return start_bit + delivered_bit + slip;
      return start_bit + delivered_bit;
    endfunction

    function bit lane_bit(longint index);
      bit [7:0] value = lane_byte(index / 8);
      return value[7-int'(index%8)];
    endfunction

    function bit [15:0] next_word();
      bit [15:0] value;
      for (int k = 0; k < 16; k++) value[15-k] = lane_bit(lane_bit_of(delivered + k));
      delivered += 16;
      return value;
    endfunction

    // Lane frame of the last delivered bit
    function longint current_frame();
      return lane_bit_of(delivered - 1) / LANE_FRAME_BITS;
    endfunction
  endclass

  // LANE REFERENCE MODEL
  // The lane rules of the specification, applied per lane word. Decisions of the
  // search and check word take effect CHECK_LATENCY cycles after the word is
  // sampled, those of the MFAS word MARKER_LATENCY cycles after, and those of a
  // stopped period STOP_LATENCY cycles after the idle cycle that completes it.
  localparam int OUT_LATENCY = 2;
  localparam int CHECK_LATENCY = 2;
  localparam int MARKER_LATENCY = 3;
  localparam int STOP_LATENCY = 1;

  typedef enum int {
    HUNT,
    CONFIRM,
    IN_FRAME
  } state_e;

  typedef enum int {
    MARK_NONE,
    MARK_CANDIDATE,
    MARK_CONFIRMING,
    MARK_COUNTED
  } mark_e;

  typedef struct packed {
    bit oof;
    bit oor;
    bit oollm;
    bit oomfas;
    bit [4:0] number;
  } model_status_t;

  typedef struct packed {
    bit fas;
    bit llm;
    bit mfas;
  } model_errors_t;

  typedef struct {
    longint cycle;
    model_status_t status;
  } snapshot_t;

  typedef struct {
    longint cycle;
    model_errors_t errors;
  } pulse_t;

  typedef struct {
    longint cycle;  // output cycle
    bit [15:0] data;
    int word;
    int row;
    int frame;
    longint first_bit;  // delivered bit of the word's first bit
  } aligned_t;

  class lane_model;
    int position;
    longint base_bit;  // delivered bits before the last reset
    bit [15:0] older;
    bit [15:0] newer;
    longint words;  // words received since reset
    state_e state;
    mark_e mark;
    int offset;
    int count_next;  // lane frame word of the next aligned word
    int bad_fas;
    int llm_received;
    int llm_expected;
    bit llm_known;
    int mfas_expected;
    bit recovered;
    int accepted;
    int bad_number;
    int flywheel;
    bit oollm;
    bit oomfas;
    int bad_llm;
    int bad_mfas;
    int candidates[$];  // window offsets of the candidates
    snapshot_t snapshots[$];
    pulse_t pulses[$];
    aligned_t aligned[$];

    function new(int position);
      this.position = position;
      reset(0);
    endfunction

    function void reset(longint base_bit);
      this.base_bit = base_bit;
      words = 0;
      state = HUNT;
      mark = MARK_NONE;
      offset = 0;
      count_next = 0;
      bad_fas = 0;
      llm_received = 0;
      llm_expected = 0;
      llm_known = 0;
      mfas_expected = 0;
      recovered = 0;
      accepted = 0;
      bad_number = 0;
      flywheel = 0;
      oollm = 0;
      oomfas = 0;
      bad_llm = 0;
      bad_mfas = 0;
      candidates.delete();
      snapshots.delete();
      pulses.delete();
      aligned.delete();
    endfunction

    function model_status_t status();
      model_status_t result;
      result.oof    = state != IN_FRAME;
      result.oor    = !recovered;
      result.oollm  = oollm;
      result.oomfas = oomfas;
      result.number = 5'(accepted);
      return result;
    endfunction

    function void post(longint cycle, model_errors_t errors);
      snapshots.push_back('{cycle, status()});
      if (errors != '0) pulses.push_back('{cycle, errors});
    endfunction

    function void leave_frame();
      state = HUNT;
      bad_fas = 0;
      recovered = 0;
      bad_number = 0;
    endfunction

    function void count_fas(bit bad, ref model_errors_t errors);
      if (!bad) begin
        bad_fas = 0;
        return;
      end
      errors.fas = 1'b1;
      bad_fas++;
      if (bad_fas == BAD_LIMIT) leave_frame();
    endfunction

    function void count_markers(bit llm_bad, bit mfas_bad, bit on_flywheel,
                                ref model_errors_t errors);
      errors.llm  = llm_bad;
      errors.mfas = mfas_bad;
      if (llm_bad) begin
        if (bad_llm < BAD_LIMIT - 1) bad_llm++;
        else oollm = 1'b1;
      end else begin
        bad_llm = 0;
        oollm   = 1'b0;
      end
      if (mfas_bad) begin
        if (bad_mfas < BAD_LIMIT - 1) bad_mfas++;
        else oomfas = 1'b1;
      end else begin
        bad_mfas = 0;
        oomfas   = 1'b0;
      end
      if (recovered) begin
        if (on_flywheel) begin
          bad_number = 0;
        end else if (bad_number == BAD_LIMIT - 1) begin
          recovered  = 1'b0;
          bad_number = 0;
        end else begin
          bad_number++;
        end
      end
    endfunction

    // A lane word sampled in the given cycle
    function void word(bit [15:0] value, longint cycle);
      bit [47:0] window = {older, newer, value};
      bit candidate = 1'b0;
      bit held;
      int this_count;
      int check_count;
      int shift;
      model_errors_t errors = '0;
      aligned_t out;

      // Search and check
      held = mark != MARK_NONE && count_next <= 3;
      if (state == HUNT && words >= 2 && !held) begin
        for (int o = 0; o < 16; o++) begin
          if (window[47-o-:32] == SEARCH) begin
            candidate = 1'b1;
            offset = o;
            break;
          end
        end
      end
      check_count = offset > 8 ? 1 : 2;
      if (candidate) begin
        this_count = check_count;
        state = CONFIRM;
        mark = MARK_CANDIDATE;
        candidates.push_back(offset);
      end else begin
        this_count = count_next;
        if (state != HUNT && this_count == check_count) begin
          bit hit = window[39-offset-:24] == CHECK;
          if (state == CONFIRM) begin
            if (hit) begin
              state   = IN_FRAME;
              mark    = MARK_CONFIRMING;
              bad_fas = 0;
            end else begin
              state = HUNT;
              mark  = MARK_NONE;
            end
          end else begin
            mark = MARK_COUNTED;
            count_fas(!hit, errors);
          end
        end
      end
      count_next = (this_count + 1) % LANE_FRAME_WORDS;

      // Aligned word ending in this one
      shift = (offset + 8) % 16;
      out.cycle = cycle + OUT_LATENCY;
      out.data = shift == 0 ? value : 16'({newer, value} >> (16 - shift));
      out.word = this_count % 8;
      out.row = (this_count / 8) % FRAME_ROWS;
      out.first_bit = base_bit + 16 * words + shift - (shift == 0 ? 0 : 16);
      if (out.word == 0 && out.row == 0) flywheel = (flywheel + 1) % LLM_COUNT;
      out.frame = flywheel;
      aligned.push_back(out);
      post(cycle + CHECK_LATENCY, errors);

      // LLM and MFAS
      errors = '0;
      if (this_count == LLM_BYTE / 2) llm_received = out.data[7:0];
      if (this_count == MFAS_BYTE / 2 && mark != MARK_NONE) begin
        mark_e kind = mark;
        int mfas = out.data[15:8] ^ 8'hFF;
        bit numbered = llm_received < LLM_COUNT;
        bit was_recovered = recovered;  // a lane frame that withdraws a number accepts none
        mark = MARK_NONE;
        // In IR the whole LLM must equal the flywheel, which carries the LLM due
        // in this lane frame since it stepped at the lane frame's first word.
        if (kind == MARK_COUNTED) begin
          count_markers(!(llm_known && llm_received == llm_expected), mfas != mfas_expected,
                        llm_received == flywheel, errors);
        end
        // In OOR a number is accepted only from an LLM that is the previous one plus 20
        if ((kind == MARK_CONFIRMING || kind == MARK_COUNTED) && !was_recovered && state == IN_FRAME
            && numbered && llm_known && llm_received == llm_expected) begin
          recovered  = 1'b1;
          accepted   = llm_received % LANES;
          flywheel   = llm_received;
          bad_number = 0;
        end
        llm_known     = numbered;
        llm_expected  = (llm_received + FRAMES_PER_LANE_FRAME) % LLM_COUNT;
        mfas_expected = (mfas + FRAMES_PER_LANE_FRAME) % 256;
      end
      post(cycle + MARKER_LATENCY, errors);

      older = newer;
      newer = value;
      words++;
    endfunction

    // A stopped period completed by the idle cycle given
    function void stop(longint cycle);
      model_errors_t errors = '0;
      if (state == CONFIRM) begin
        state = HUNT;
        mark  = MARK_NONE;
      end else if (state == IN_FRAME) begin
        count_fas(1'b1, errors);
        count_markers(1'b1, 1'b1, 1'b0, errors);
      end
      post(cycle + STOP_LATENCY, errors);
    endfunction
  endclass

endpackage
