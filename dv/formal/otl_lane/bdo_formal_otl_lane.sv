// Formal harness for the lane frame alignment of bdo_otl_rx_lane, at a short lane frame.

module bdo_formal_otl_lane
  import bdo_otl_pkg::*;
#(
    parameter int unsigned POSITION = 2,
    parameter int unsigned LANE_FRAME_LENGTH = 16
) (
    input logic     clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input lane_rx_t lane_rx,
    input logic     period_tick,
    input logic     stop_tick
);

  localparam int unsigned OFFSETS = LANE_WORD_BITS;
  localparam int unsigned WINDOW_BITS = 3 * LANE_WORD_BITS;
  localparam int unsigned COUNT_W = $clog2(LANE_FRAME_LENGTH) + 2;
  localparam int unsigned FRAME_ROWS = 1;  // at most 160 lane words per lane frame
  localparam int unsigned PIPE_CYCLES = 3;  // lane_rx to the aligned word
  localparam integration_t SHORT_PERIODS = 12'd3;
  localparam logic [1:0] STATE_HUNT = 2'd0;  // align_state encoding of bdo_otl_rx_lane
  localparam logic [1:0] STATE_CONFIRM = 2'd1;
  localparam logic [1:0] STATE_IN_FRAME = 2'd2;

  if (LANE_FRAME_LENGTH > LANE_FRAME_FRAMES * BLOCK_WORDS) begin : g_too_long
    $error("the harness covers lane frames of at most 160 lane words");
  end

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [$clog2(OFFSETS)-1:0] offset_t;

  // DESIGN UNDER TEST
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the OOF flag is observed here
  lane_word_t   word;
  lane_status_t status;
  lane_errors_t errors;
  /* verilator lint_on UNUSEDSIGNAL */

  bdo_otl_rx_lane #(
      .POSITION         (POSITION),
      .LANE_FRAME_LENGTH(LANE_FRAME_LENGTH)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .lane_rx    (lane_rx),
      .period_tick(period_tick),
      .stop_tick  (stop_tick),
      .lof_periods(SHORT_PERIODS),
      .lor_periods(SHORT_PERIODS),
      .word       (word),
      .status     (status),
      .errors     (errors)
  );

  // The candidate event and offset are taken from the lane only to know which
  // position to follow. Every bit of evidence is checked here against lane_rx.
  logic    dut_candidate;
  offset_t dut_index;

  assign dut_candidate = u_dut.candidate;
  assign dut_index     = u_dut.s1_index;

  // LANE STREAM
  // Bit j of the physical word, counted from the first bit on the wire, is bit
  // j div 5 of position j mod 5, first bit first.
  function automatic lane_data_t position_bits(input phy_data_t data);
    lane_data_t bits;
    bits = '0;
    for (int j = 0; j < PHY_WORD_BITS; j++) begin
      if (j % PHY_POSITIONS == POSITION) begin
        bits = {bits[LANE_WORD_BITS-2:0], data[PHY_WORD_BITS-1-j]};
      end
    end
    return bits;
  endfunction

  logic             cap_valid;
  logic             cap_loaded;
  logic       [1:0] stored;  // words behind the captured one
  lane_data_t       cap_word;
  lane_data_t       newer_word;
  lane_data_t       older_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid  <= 1'b0;
      cap_loaded <= 1'b0;
      stored     <= '0;
    end else begin
      cap_valid <= lane_rx.valid;
      if (lane_rx.valid) begin
        cap_loaded <= 1'b1;
      end
      if (cap_valid && stored != 2'd2) begin
        stored <= stored + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_rx.valid) begin
      cap_word <= position_bits(lane_rx.data);
    end
    if (cap_valid) begin
      newer_word <= cap_word;
      older_word <= newer_word;
    end
  end

  // A search hit at o is OA1 OA1 OA2 OA2 at window bit o, and a check hit at o is
  // OA1 OA2 OA2 at window bit o + 8.
  logic [WINDOW_BITS-1:0] window;
  logic [    OFFSETS-1:0] search_hit;
  logic [    OFFSETS-1:0] check_hit;

  assign window = {older_word, newer_word, cap_word};

  always_comb begin
    for (int o = 0; o < OFFSETS; o++) begin
      search_hit[o] = window[WINDOW_BITS-1-o-:32] == LANE_SEARCH_PATTERN;
      check_hit[o]  = window[WINDOW_BITS-9-o-:24] == LANE_CHECK_PATTERN;
    end
  end

  // DECISION STAGE
  logic               s1_valid;
  logic               s1_searched;
  logic [OFFSETS-1:0] s1_search_hit;
  logic [OFFSETS-1:0] s1_check_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid    <= 1'b0;
      s1_searched <= 1'b0;
    end else begin
      s1_valid    <= cap_valid;
      s1_searched <= cap_valid && stored == 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid) begin
      s1_search_hit <= search_hit;
      s1_check_hit  <= check_hit;
    end
  end

  logic lower_hit;

  always_comb begin
    lower_hit = 1'b0;
    for (int o = 0; o < OFFSETS; o++) begin
      if (offset_t'(o) < dut_index && s1_search_hit[o]) begin
        lower_hit = 1'b1;
      end
    end
  end

  // CANDIDATE SHADOW
  logic    tracking;
  logic    seen_search;  // search pattern at the candidate word
  logic    stopped;  // a stop tick since the candidate
  offset_t candidate_offset;
  count_t  words_since;  // valid words after the candidate word

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking         <= 1'b0;
      seen_search      <= 1'b0;
      stopped          <= 1'b0;
      candidate_offset <= '0;
      words_since      <= '0;
    end else if (dut_candidate) begin
      tracking         <= 1'b1;
      seen_search      <= s1_searched && s1_search_hit[dut_index];
      stopped          <= 1'b0;
      candidate_offset <= dut_index;
      words_since      <= '0;
    end else begin
      if (stop_tick) begin
        stopped <= 1'b1;
      end
      if (s1_valid && tracking && words_since != '1) begin
        words_since <= words_since + 1'b1;
      end
    end
  end

  // The s1 word is word words_since + 1 after the candidate
  logic confirm_evidence;
  logic evidence_q;
  logic oof_q;
  logic in_frame_declared;

  assign confirm_evidence = tracking && seen_search && !stopped && !stop_tick && s1_valid
      && s1_searched && words_since == count_t'(LANE_FRAME_LENGTH - 1)
      && s1_check_hit[candidate_offset];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evidence_q <= 1'b0;
      oof_q      <= 1'b1;
    end else begin
      evidence_q <= confirm_evidence;
      oof_q      <= status.oof;
    end
  end

  assign in_frame_declared = oof_q && !status.oof;

  // Next lane word position of the lane, and the one the shadow expects in
  // CONFIRM: the candidate word is lane frame word 1 or 2.
  count_t dut_position;
  count_t shadow_position;
  count_t candidate_word;

  assign dut_position = count_t'((int'(u_dut.frame_count) * FRAME_ROWS + int'(u_dut.row_count))
      * BLOCK_WORDS + int'(u_dut.word_count));
  assign candidate_word = (candidate_offset > offset_t'(8)) ? count_t'(1) : count_t'(2);
  assign shadow_position = (candidate_word + words_since + 1'b1 >= count_t'(LANE_FRAME_LENGTH)) ?
      candidate_word + words_since + 1'b1 - count_t'(LANE_FRAME_LENGTH) :
      candidate_word + words_since + 1'b1;

  // ALIGNED WORD
  // The word put out for the s1 word is the 16 bits that end in it, at the
  // offset in force. None of them waits for a later lane word.
  offset_t    aligned_start;  // first bit of the word in the older word
  lane_data_t aligned_expected;
  logic       aligned_known;

  assign aligned_start = u_dut.offset_next + offset_t'(8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_known <= 1'b0;
    end else if (s1_valid) begin
      aligned_known <= stored == 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      aligned_expected <= (aligned_start == '0) ? newer_word :
          lane_data_t'({older_word, newer_word} >> (LANE_WORD_BITS - int'(aligned_start)));
    end
  end

  // IDLE TRACKING
  logic [1:0] idle_cycles;  // cycles without a word, up to the pipeline depth

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= '0;
    end else if (lane_rx.valid) begin
      idle_cycles <= '0;
    end else if (idle_cycles != 2'(PIPE_CYCLES)) begin
      idle_cycles <= idle_cycles + 1'b1;
    end
  end

`ifdef FORMAL
  // RESET AT START
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // The rx timer ticks only after a lane frame period without words
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    assume (!stop_tick || (idle_cycles == 2'(PIPE_CYCLES) && !lane_rx.valid));
  end
`endif

  // ASSERTIONS
  // Main results
  a_in_frame_needs_evidence :
  assert property (@(posedge clk) disable iff (!rst_n) !in_frame_declared || evidence_q);
  a_candidate_has_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dut_candidate || (s1_searched && s1_search_hit[dut_index]));
  a_candidate_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) !dut_candidate || !lower_hit);
  a_aligned_word_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !aligned_known || u_dut.s2_data == aligned_expected);
  a_hunt_takes_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.align_state == STATE_HUNT
      && s1_valid && s1_searched && |s1_search_hit && !u_dut.search_held) || dut_candidate);

  // Induction lemmas
  l_valid_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid == u_dut.cap_valid && s1_valid == u_dut.s1_valid);
  l_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored == u_dut.history_words
      && (!s1_valid || s1_searched == u_dut.s1_primed) && (stored == '0 || cap_loaded));
  l_cap_word :
  assert property (@(posedge clk) disable iff (!rst_n) !cap_loaded || cap_word == u_dut.cap_data);
  l_history :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stored == '0 || newer_word == u_dut.history[LANE_WORD_BITS-1:0])
      && (stored != 2'd2 || older_word == u_dut.history[2*LANE_WORD_BITS-1:LANE_WORD_BITS]));
  l_s1_hits :
  assert property (@(posedge clk) disable iff (!rst_n) !(s1_valid && s1_searched)
      || (u_dut.s1_found == |s1_search_hit && (!u_dut.s1_found || s1_search_hit[dut_index])
      && u_dut.s1_check_hit == s1_check_hit[u_dut.offset]));
  l_primed_out_of_hunt :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.align_state == STATE_HUNT
      || (stored == 2'd2 && (!s1_valid || s1_searched)));
  l_confirm_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.align_state != STATE_CONFIRM
      || (tracking && seen_search && !stopped && candidate_offset == u_dut.offset
      && words_since < count_t'(LANE_FRAME_LENGTH) && dut_position == shadow_position));
  l_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.align_state inside {STATE_HUNT, STATE_CONFIRM, STATE_IN_FRAME}
      && dut_position < count_t'(LANE_FRAME_LENGTH) && int'(u_dut.row_count) < FRAME_ROWS);
  l_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(oof_q && u_dut.align_state == STATE_IN_FRAME) || evidence_q);

  // Reachability
  c_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) dut_candidate);
  c_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame_declared);
  c_confirm_failed :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.align_state == STATE_CONFIRM && u_dut.check_failed);
  c_stop_in_confirm :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.align_state == STATE_CONFIRM && stop_tick);
  c_recovered :
  cover property (@(posedge clk) disable iff (!rst_n) !status.oor);

endmodule
