// One receive position of a physical lane: lane frame alignment, lane alarms and LLM flywheel.

module bdo_otl_rx_lane
  import bdo_otl_pkg::*;
#(
    parameter int unsigned POSITION = 0,  // bit position in the physical lane, 0 to 4
    // Lane words per lane frame. Only the formal harness sets a smaller value.
    parameter int unsigned LANE_FRAME_LENGTH = LANE_FRAME_WORDS,
    parameter type lane_rx_t = bdo_otl_pkg::lane_rx_t
) (
    input  logic         clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  lane_rx_t     lane_rx,
    input  logic         period_tick,
    input  logic         stop_tick,
    input  integration_t lof_periods,
    input  integration_t lor_periods,
    output lane_word_t   word,
    output lane_status_t status,
    output lane_errors_t errors
);

  // GEOMETRY
  localparam int unsigned OFFSETS = LANE_WORD_BITS;
  localparam int unsigned OFFSET_W = $clog2(OFFSETS);
  localparam int unsigned HISTORY_BITS = 2 * LANE_WORD_BITS;
  localparam int unsigned WINDOW_BITS = HISTORY_BITS + LANE_WORD_BITS - 1;  // last bit never needed
  localparam int unsigned OA1_HITS = OFFSETS + 8;  // window bits 0 to 23
  localparam int unsigned OA2_HITS = OFFSETS + 24;  // window bits 16 to 39
  localparam int unsigned ROW_WORDS = LANE_FRAME_FRAMES * BLOCK_WORDS;
  localparam int unsigned FRAME_ROWS =
      (LANE_FRAME_LENGTH >= ROW_WORDS) ? LANE_FRAME_LENGTH / ROW_WORDS : 1;
  localparam int unsigned FRAMES = LANE_FRAME_LENGTH / (FRAME_ROWS * BLOCK_WORDS);
  localparam int unsigned FRAME_W = (FRAMES > 1) ? $clog2(FRAMES) : 1;
  localparam int unsigned BAD_W = $clog2(BAD_LANE_FRAMES);
  localparam int unsigned LLM_WORD = FAS_LLM_BYTE / 2;
  localparam int unsigned MFAS_WORD = FAS_MFAS_BYTE / 2;
  localparam int unsigned LLM_LSB = 8 * (1 - FAS_LLM_BYTE % 2);
  localparam int unsigned MFAS_LSB = 8 * (1 - FAS_MFAS_BYTE % 2);

  localparam logic [7:0] OA1 = LANE_SEARCH_PATTERN[31:24];
  localparam logic [7:0] OA2 = LANE_SEARCH_PATTERN[7:0];
  localparam llm_t LLM_STEP = llm_t'(FRAMES);  // 20 at the real lane frame length
  localparam llm_t LLM_LAST = llm_t'(LLM_COUNT - 1);

  if (FRAMES * FRAME_ROWS * BLOCK_WORDS != LANE_FRAME_LENGTH || FRAMES > LANE_FRAME_FRAMES
      || POSITION >= PHY_POSITIONS) begin : g_bad_parameter
    $error("LANE_FRAME_LENGTH must be 8 x frames x rows, and POSITION below 5");
  end

  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [BAD_W-1:0] bad_count_t;
  typedef logic [FRAME_W-1:0] frame_count_t;

  typedef enum logic [1:0] {
    ALIGN_HUNT     = 2'd0,
    ALIGN_CONFIRM  = 2'd1,
    ALIGN_IN_FRAME = 2'd2
  } align_state_e;

  // What the LLM and MFAS of the lane frame under way are read for
  typedef enum logic [1:0] {
    MARKER_NONE       = 2'd0,
    MARKER_CANDIDATE  = 2'd1,
    MARKER_CONFIRMING = 2'd2,
    MARKER_COUNTED    = 2'd3
  } marker_kind_e;

  function automatic integration_t count_up(input integration_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  function automatic bad_count_t bad_up(input bad_count_t value);
    return (value == bad_count_t'(BAD_LANE_FRAMES - 1)) ? value : value + 1'b1;
  endfunction

  // LLM mod 20 as 4 x ((LLM div 4) mod 5) + LLM mod 4. Because 16 is 1 modulo 5,
  // (LLM div 4) mod 5 is the sum of its two hex digits modulo 5.
  function automatic lane_t lane_number(input llm_t llm);
    logic [4:0] digit_sum;
    logic [2:0] residue;
    digit_sum = 5'(llm[7:6]) + 5'(llm[5:2]);
    if (digit_sum >= 5'd15) begin
      residue = 3'(digit_sum - 5'd15);
    end else if (digit_sum >= 5'd10) begin
      residue = 3'(digit_sum - 5'd10);
    end else if (digit_sum >= 5'd5) begin
      residue = 3'(digit_sum - 5'd5);
    end else begin
      residue = digit_sum[2:0];
    end
    return {residue, llm[1:0]};
  endfunction

  function automatic llm_t llm_after(input llm_t llm);
    logic [8:0] sum;
    sum = 9'(llm) + 9'(LLM_STEP);
    return (sum >= 9'(LLM_COUNT)) ? llm_t'(sum - 9'(LLM_COUNT)) : llm_t'(sum);
  endfunction

  // DEMULTIPLEX
  lane_data_t lane_data;

  for (genvar index = 0; index < LANE_WORD_BITS; index++) begin : g_demux
    assign lane_data[LANE_WORD_BITS-1-index] =
        lane_rx.data[PHY_WORD_BITS-1-PHY_POSITIONS*index-POSITION];
  end

  // CAPTURE
  logic       cap_valid;
  lane_data_t cap_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid <= 1'b0;
    end else begin
      cap_valid <= lane_rx.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_rx.valid) begin
      cap_data <= lane_data;
    end
  end

  // The two words before the captured one, older word in the upper half
  logic [HISTORY_BITS-1:0] history;
  logic [             1:0] history_words;
  logic                    primed;

  always_ff @(posedge clk) begin
    if (cap_valid) begin
      history <= {history[LANE_WORD_BITS-1:0], cap_data};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_words <= '0;
    end else if (cap_valid && !primed) begin
      history_words <= history_words + 1'b1;
    end
  end

  assign primed = history_words == 2'd2;

  // SEARCH
  // Window bit 0 is the first bit of the older history word. A search hit at
  // window bit o is OA1 OA1 OA2 OA2 starting there, and a check hit is OA1 OA2
  // OA2 starting at o + 8.
  logic [WINDOW_BITS-1:0] window;
  logic [   OA1_HITS-1:0] is_oa1;
  logic [  OA2_HITS-1:16] is_oa2;
  logic [    OFFSETS-1:0] search_hit;
  logic [    OFFSETS-1:0] check_hit;

  assign window = {history, cap_data[LANE_WORD_BITS-1:1]};

  for (genvar bit_index = 0; bit_index < OA1_HITS; bit_index++) begin : g_oa1
    assign is_oa1[bit_index] = window[WINDOW_BITS-1-bit_index-:8] == OA1;
  end

  for (genvar bit_index = 16; bit_index < OA2_HITS; bit_index++) begin : g_oa2
    assign is_oa2[bit_index] = window[WINDOW_BITS-1-bit_index-:8] == OA2;
  end

  for (genvar o = 0; o < OFFSETS; o++) begin : g_offset
    assign check_hit[o]  = is_oa1[o+8] & is_oa2[o+16] & is_oa2[o+24];
    assign search_hit[o] = is_oa1[o] & check_hit[o];
  end

  // PRIORITY ENCODE
  // A tree keeps the lowest hit four levels deep, and its result is registered
  // with the word.
  for (genvar level = 0; level <= OFFSET_W; level++) begin : g_encode
    localparam int unsigned NODES = OFFSETS >> level;
    logic [NODES-1:0]               found;
    logic [NODES-1:0][OFFSET_W-1:0] index;

    if (level == 0) begin : g_leaves
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign found[node] = search_hit[node];
        assign index[node] = OFFSET_W'(node);
      end
    end else begin : g_nodes
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign found[node] = g_encode[level-1].found[2*node] | g_encode[level-1].found[2*node+1];
        assign index[node] = g_encode[level-1].found[2*node] ?
            g_encode[level-1].index[2*node] : g_encode[level-1].index[2*node+1];
      end
    end
  end

  logic    s1_valid;
  logic    s1_primed;
  logic    s1_found;
  offset_t s1_index;
  logic    s1_check_hit;  // check hit at the offset in force for this word
  offset_t offset;  // window bit of the search hit that set the alignment
  offset_t offset_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= cap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid) begin
      s1_primed    <= primed;
      s1_found     <= g_encode[OFFSET_W].found[0];
      s1_index     <= g_encode[OFFSET_W].index[0];
      s1_check_hit <= check_hit[offset_next];
    end
  end

  // FRAME ALIGNMENT
  // A hit at window bit o starts the lane frame 8 bits earlier. The s1 word then
  // completes lane frame word 1 for o above 8 and word 2 otherwise, the check word.
  localparam offset_t SEARCH_LEAD = offset_t'(8);  // lane frame start to the hit, bits
  align_state_e align_state;
  align_state_e align_state_next;
  marker_kind_e marker_kind;
  marker_kind_e marker_kind_next;
  bad_count_t   bad_fas;
  bad_count_t   bad_fas_next;
  logic         candidate;
  logic         search_held;
  logic         check;
  logic         check_failed;
  block_word_t  candidate_word;
  block_word_t  check_word;
  logic         marker;  // s2 holds the MFAS word of a lane frame
  logic         counted_stop;
  logic         fas_error;

  // Position of the next word in its lane frame
  frame_count_t frame_count;
  block_row_t   row_count;
  block_word_t  word_count;
  frame_count_t this_frame;
  block_row_t   this_row;
  block_word_t  this_word;
  logic         this_head;  // first block of the lane frame

  assign candidate_word = (s1_index > SEARCH_LEAD) ? block_word_t'(1) : block_word_t'(2);
  assign check_word = (offset > SEARCH_LEAD) ? block_word_t'(1) : block_word_t'(2);

  // After a counted lane frame leaves IF, the search waits until its MFAS word
  // has passed, so the LLM and MFAS of that lane frame are still read.
  assign search_held = (marker_kind != MARKER_NONE) && frame_count == '0 && row_count == '0
      && word_count <= block_word_t'(MFAS_WORD);
  assign candidate = s1_valid && s1_primed && s1_found && (align_state == ALIGN_HUNT)
      && !search_held;
  assign offset_next = candidate ? s1_index : offset;

  assign this_frame = candidate ? '0 : frame_count;
  assign this_row = candidate ? '0 : row_count;
  assign this_word = candidate ? candidate_word : word_count;
  assign this_head = (this_frame == '0) && (this_row == '0);

  assign check = s1_valid && (align_state != ALIGN_HUNT) && frame_count == '0 && row_count == '0
      && word_count == check_word;
  assign check_failed = check && !s1_check_hit;
  assign counted_stop = stop_tick && (align_state == ALIGN_IN_FRAME);
  assign fas_error = (check_failed && align_state == ALIGN_IN_FRAME) || counted_stop;

  always_comb begin
    align_state_next = align_state;
    marker_kind_next = marker_kind;
    bad_fas_next = bad_fas;

    if (marker) begin
      marker_kind_next = MARKER_NONE;
    end

    case (align_state)
      ALIGN_HUNT: begin
        if (candidate) begin
          align_state_next = ALIGN_CONFIRM;
          marker_kind_next = MARKER_CANDIDATE;
        end
      end
      ALIGN_CONFIRM: begin
        if (stop_tick || check_failed) begin
          align_state_next = ALIGN_HUNT;
          marker_kind_next = MARKER_NONE;
        end else if (check) begin
          align_state_next = ALIGN_IN_FRAME;
          marker_kind_next = MARKER_CONFIRMING;
        end
      end
      default: begin
        if (check) begin
          marker_kind_next = MARKER_COUNTED;
        end
        if (fas_error) begin
          bad_fas_next = bad_up(bad_fas);
          if (bad_fas == bad_count_t'(BAD_LANE_FRAMES - 1)) begin
            align_state_next = ALIGN_HUNT;
          end
        end else if (check) begin
          bad_fas_next = '0;
        end
      end
    endcase

    if (align_state_next != ALIGN_IN_FRAME) begin
      bad_fas_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_state <= ALIGN_HUNT;
      marker_kind <= MARKER_NONE;
      bad_fas     <= '0;
      offset      <= '0;
      frame_count <= '0;
      row_count   <= '0;
      word_count  <= '0;
    end else begin
      align_state <= align_state_next;
      marker_kind <= marker_kind_next;
      bad_fas     <= bad_fas_next;
      offset      <= offset_next;

      if (s1_valid) begin
        word_count  <= this_word + 1'b1;
        row_count   <= this_row;
        frame_count <= this_frame;
        if (this_word == block_word_t'(BLOCK_WORDS - 1)) begin
          if (this_row == block_row_t'(FRAME_ROWS - 1)) begin
            row_count   <= '0;
            frame_count <= (this_frame == frame_count_t'(FRAMES - 1)) ? '0 : this_frame + 1'b1;
          end else begin
            row_count <= this_row + 1'b1;
          end
        end
      end
    end
  end

  // ALIGNED WORD
  // In s1 the history holds the s1 word and the one before it. The aligned word
  // ends in the s1 word, so it is the s1 word itself when o is 8.
  logic                     s2_valid;
  logic                     s2_head;
  lane_data_t               s2_data;
  block_word_t              s2_word;
  block_row_t               s2_row;
  offset_t                  shift;  // (o - 8) mod 16
  logic        [OFFSET_W:0] select_low;

  assign shift = {~offset_next[OFFSET_W-1], offset_next[OFFSET_W-2:0]};
  assign select_low = {1'b0, offset_t'(-shift)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_data <= history[select_low+:LANE_WORD_BITS];
      s2_word <= this_word;
      s2_row  <= this_row;
      s2_head <= this_head;
    end
  end

  // LANE MARKERS
  llm_t llm_received;
  logic [7:0] mfas_received;
  logic llm_numbered;  // the received LLM is below 240
  lane_t llm_lane;
  logic llm_word;

  assign llm_word = s2_valid && s2_head && s2_word == block_word_t'(LLM_WORD);
  assign marker = s2_valid && s2_head && s2_word == block_word_t'(MFAS_WORD);
  assign mfas_received = s2_data[MFAS_LSB+:8] ^ MFAS_KEY;
  assign llm_numbered = llm_received <= LLM_LAST;
  assign llm_lane = lane_number(llm_received);

  always_ff @(posedge clk) begin
    if (llm_word) begin
      llm_received <= s2_data[LLM_LSB+:8];
    end
  end

  // Previous lane frame, kept as the values the next one must carry
  llm_t llm_expected;
  logic llm_expected_valid;  // the previous LLM was below 240
  logic [7:0] mfas_expected;
  logic marker_read;
  logic marker_counted;
  logic llm_in_sequence;  // the LLM is the previous one plus 20
  logic llm_error;
  logic mfas_error;

  assign marker_read = marker && (marker_kind != MARKER_NONE);
  assign marker_counted = marker && (marker_kind == MARKER_COUNTED);
  assign llm_in_sequence = llm_expected_valid && llm_received == llm_expected;
  assign llm_error = (marker_counted && !llm_in_sequence) || counted_stop;
  assign mfas_error = (marker_counted && mfas_received != mfas_expected) || counted_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llm_expected       <= '0;
      llm_expected_valid <= 1'b0;
      mfas_expected      <= '0;
    end else if (marker_read) begin
      llm_expected       <= llm_after(llm_received);
      llm_expected_valid <= llm_numbered;
      mfas_expected      <= mfas_received + LLM_STEP;
    end
  end

  // LANE NUMBER RECOVERY
  // A number is accepted only from an LLM without error against the previous
  // lane frame, not just one of the same number, so that a two-bit error that
  // keeps the number cannot load the flywheel 20 off.
  logic       recovered;
  logic       recovered_next;
  lane_t      accepted;
  bad_count_t bad_number;
  bad_count_t bad_number_next;
  logic       accept;
  logic       number_event;
  logic       flywheel_match;
  llm_t       flywheel;

  assign accept = marker && (marker_kind == MARKER_CONFIRMING || marker_kind == MARKER_COUNTED)
      && !recovered && align_state == ALIGN_IN_FRAME && llm_numbered && llm_in_sequence;
  assign number_event = marker_counted || counted_stop;
  assign flywheel_match = marker_counted && llm_received == flywheel;

  always_comb begin
    recovered_next  = recovered;
    bad_number_next = bad_number;
    if (align_state_next != ALIGN_IN_FRAME) begin
      recovered_next  = 1'b0;
      bad_number_next = '0;
    end else if (!recovered) begin
      recovered_next  = accept;
      bad_number_next = '0;
    end else if (number_event) begin
      if (flywheel_match) begin
        bad_number_next = '0;
      end else if (bad_number == bad_count_t'(BAD_LANE_FRAMES - 1)) begin
        recovered_next  = 1'b0;
        bad_number_next = '0;
      end else begin
        bad_number_next = bad_number + 1'b1;
      end
    end
  end

  // The flywheel is the frame tag of the word in s2, so at an MFAS word it holds
  // the LLM due in that lane frame. It takes the LLM of the accepting lane frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recovered  <= 1'b0;
      bad_number <= '0;
      accepted   <= '0;
      flywheel   <= '0;
    end else begin
      recovered  <= recovered_next;
      bad_number <= bad_number_next;
      if (accept) begin
        accepted <= llm_lane;
        flywheel <= llm_received;
      end else if (s1_valid && this_word == '0 && this_row == '0) begin
        flywheel <= (flywheel == LLM_LAST) ? '0 : flywheel + 1'b1;
      end
    end
  end

  // MARKER ALARMS
  // Runs of errored counted lane frames, kept through OOF
  bad_count_t bad_llm;
  bad_count_t bad_mfas;
  logic       oollm;
  logic       oomfas;
  logic       counted;

  assign counted = marker_counted || counted_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_llm  <= '0;
      bad_mfas <= '0;
      oollm    <= 1'b0;
      oomfas   <= 1'b0;
    end else if (counted) begin
      if (llm_error) begin
        bad_llm <= bad_up(bad_llm);
        if (bad_llm == bad_count_t'(BAD_LANE_FRAMES - 1)) begin
          oollm <= 1'b1;
        end
      end else begin
        bad_llm <= '0;
        oollm   <= 1'b0;
      end
      if (mfas_error) begin
        bad_mfas <= bad_up(bad_mfas);
        if (bad_mfas == bad_count_t'(BAD_LANE_FRAMES - 1)) begin
          oomfas <= 1'b1;
        end
      end else begin
        bad_mfas <= '0;
        oomfas   <= 1'b0;
      end
    end
  end

  // LOSS OF FRAME AND RECOVERY
  integration_t oof_periods;
  integration_t if_periods;
  integration_t oof_periods_up;
  integration_t if_periods_up;
  logic         lof;
  integration_t oor_periods;
  integration_t ir_periods;
  integration_t oor_periods_up;
  integration_t ir_periods_up;
  logic         lor;

  assign oof_periods_up = count_up(oof_periods);
  assign if_periods_up  = count_up(if_periods);
  assign oor_periods_up = count_up(oor_periods);
  assign ir_periods_up  = count_up(ir_periods);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oof_periods <= '0;
      if_periods  <= '0;
      lof         <= 1'b0;
    end else if (period_tick) begin
      if (align_state == ALIGN_IN_FRAME) begin
        if_periods <= if_periods_up;
        if (if_periods_up >= lof_periods) begin
          oof_periods <= '0;
          lof         <= 1'b0;
        end
      end else begin
        if_periods  <= '0;
        oof_periods <= oof_periods_up;
        if (oof_periods_up >= lof_periods) begin
          lof <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oor_periods <= '0;
      ir_periods  <= '0;
      lor         <= 1'b0;
    end else if (period_tick) begin
      if (recovered) begin
        ir_periods <= ir_periods_up;
        if (ir_periods_up >= lor_periods) begin
          oor_periods <= '0;
          lor         <= 1'b0;
        end
      end else begin
        ir_periods  <= '0;
        oor_periods <= oor_periods_up;
        if (oor_periods_up >= lor_periods) begin
          lor <= 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  lane_errors_t error_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pulse <= '0;
    end else begin
      error_pulse.fas  <= fas_error;
      error_pulse.llm  <= llm_error;
      error_pulse.mfas <= mfas_error;
    end
  end

  assign errors = error_pulse;

  always_comb begin
    word           = '0;
    word.valid     = s2_valid && recovered;
    word.data      = s2_data;
    word.word      = s2_word;
    word.block_row = s2_row;
    word.frame     = flywheel;
  end

  always_comb begin
    status        = '0;
    status.oof    = align_state != ALIGN_IN_FRAME;
    status.lof    = lof;
    status.oor    = !recovered;
    status.lor    = lor;
    status.oollm  = oollm;
    status.oomfas = oomfas;
    status.number = accepted;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_state_legal :
  assert property (align_state inside {ALIGN_HUNT, ALIGN_CONFIRM, ALIGN_IN_FRAME});

  a_position_range :
  assert property (int'(row_count) < FRAME_ROWS && int'(frame_count) < FRAMES);

  a_counts_range :
  assert property (bad_fas < bad_count_t'(BAD_LANE_FRAMES) && bad_number < bad_count_t'(
      BAD_LANE_FRAMES) && bad_llm < bad_count_t'(BAD_LANE_FRAMES) && bad_mfas < bad_count_t'(
      BAD_LANE_FRAMES));

  a_flywheel_range :
  assert property (flywheel <= LLM_LAST);

  a_number_range :
  assert property (llm_lane < lane_t'(OTL_LANES) && accepted < lane_t'(OTL_LANES));

  // Valid words after the last candidate word, for the entry check below
  int unsigned words_since_candidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_since_candidate <= 0;
    end else if (candidate) begin
      words_since_candidate <= 0;
    end else if (s1_valid) begin
      words_since_candidate <= words_since_candidate + 1;
    end
  end

  // IF is entered only from a candidate that was a search hit, at the word one
  // lane frame after it, with the check pattern found at its position.
  a_candidate_is_hit :
  assert property (candidate |-> s1_found && s1_primed);

  a_in_frame_confirmed :
  assert property (align_state != ALIGN_IN_FRAME ##1 align_state == ALIGN_IN_FRAME |-> $past(
      align_state == ALIGN_CONFIRM && check && s1_check_hit && !stop_tick
      && words_since_candidate == LANE_FRAME_LENGTH - 1
  ));

  a_candidate_only_in_hunt :
  assert property (candidate |-> align_state == ALIGN_HUNT);

  a_oof_after_five_bad :
  assert property (align_state == ALIGN_IN_FRAME ##1 align_state != ALIGN_IN_FRAME |-> $past(
      bad_fas == bad_count_t'(BAD_LANE_FRAMES - 1) && fas_error
  ));

  a_recovered_in_frame :
  assert property (recovered |-> align_state == ALIGN_IN_FRAME);

  // Acceptance is checked against the last LLM read, kept here apart from the
  // expected LLM of the error check
  llm_t previous_llm;
  logic previous_numbered;
  llm_t previous_due;
  logic accept_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_llm      <= '0;
      previous_numbered <= 1'b0;
    end else if (marker_read) begin
      previous_llm      <= llm_received;
      previous_numbered <= llm_numbered;
    end
  end

  assign previous_due = llm_after(previous_llm);
  assign accept_allowed = marker && llm_numbered && previous_numbered && llm_received == previous_due;

  a_accept_in_sequence :
  assert property (!recovered ##1 recovered |-> $past(accept_allowed));

  // The flywheel takes the accepted LLM and the bad lane frame count starts at zero
  a_accept_loads :
  assert property (accept |=> recovered && bad_number == '0 && flywheel == $past(llm_received));

  a_accept_number :
  assert property (accept |=> accepted == $past(llm_lane));

  // In IR each counted lane frame is held against the flywheel
  logic       flywheel_miss;
  bad_count_t bad_number_up;
  llm_t       flywheel_up;

  assign flywheel_miss = marker_counted && llm_received != flywheel;
  assign bad_number_up = bad_number + 1'b1;
  assign flywheel_up   = (flywheel == LLM_LAST) ? '0 : flywheel + 1'b1;

  a_flywheel_miss_counted :
  assert property (recovered && flywheel_miss |=> bad_number == $past(bad_number_up) || !recovered);

  a_flywheel_hit_restarts :
  assert property (recovered && marker_counted && !flywheel_miss |=> recovered && bad_number == '0);

  // In IR the flywheel only steps, so no received LLM moves the words
  a_flywheel_free_running :
  assert property (recovered |=> $past(flywheel) == flywheel || $past(flywheel_up) == flywheel);

  a_marker_kind_pending :
  assert property (marker_kind == MARKER_CANDIDATE |-> align_state != ALIGN_IN_FRAME);

  // The timer ticks only after many idle cycles, so no word is in the pipeline.
  a_stop_when_idle :
  assert property (stop_tick |-> !cap_valid && !s1_valid && !s2_valid);

  a_check_not_marker :
  assert property (check |-> !marker);

  a_word_in_recovery :
  assert property (word.valid |-> !status.oof && !status.oor && word.frame <= LLM_LAST
      && word.block_row < block_row_t'(FRAME_ROWS));

  a_errors_counted :
  assert property (|errors |-> $past(align_state == ALIGN_IN_FRAME || marker_counted));

  a_known_outputs :
  assert property (!$isunknown({word.valid, status, errors}));
`endif

endmodule
