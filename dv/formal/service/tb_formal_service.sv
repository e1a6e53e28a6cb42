// Simulation of the service harness with its assertions as concurrent SVA.

module tb_formal_service;
  import bdo_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned IDLE_PASS_CYCLES = 1024;
  localparam int unsigned GAP_CYCLES = 1100;  // longer than the idle timer
  localparam int unsigned GAP_AFTER_WORD = 20;
  localparam int unsigned SWEEP_CYCLES = 80;  // pass start to row capture offsets
  localparam int unsigned TRAIL_FRAMES = 2;
  localparam int unsigned STOP_STROBE_DELAY = 100;  // after the first run-out

  typedef enum int unsigned {
    STROBE_NONE,
    STROBE_BEFORE,  // the frame latches
    STROBE_AFTER,   // the next frame or pass latches
    STROBE_STOP     // the strobe falls in the stop, after the first run-out of the timer
  } strobe_e;

  logic          clk;
  logic          rst_n;
  rx_word_t      rx_word;
  rx_align_t     align;
  fec_sideband_t fec_sideband;
  logic          one_second;
  string         test_name;
  int unsigned   seed;
  longint        cycle;

  bdo_formal_service_builds u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .rx_word     (rx_word),
      .align       (align),
      .fec_sideband(fec_sideband),
      .one_second  (one_second)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Words of whole frames, in frame and in multiframe from the first word 0 after
  // reset, with optional gaps. The whole struct is driven once per cycle, because
  // the simulator merges nonblocking writes to separate members of a packed struct
  // wrongly.
  bit in_frame;
  bit skip_word0;  // a candidate restart stays out of frame until the next word 0

  task automatic send_word(input bit valid, input int unsigned fword, input int unsigned frame,
                           input bit strobe);
    rx_word_t word;
    if (valid && fword == 0) begin
      in_frame   = in_frame || !skip_word0;
      skip_word0 = 1'b0;
    end
    word           = rx_word;
    word.valid     = valid;
    word.oh_valid  = in_frame;
    word.in_mframe = 1'b1;
    if (valid) begin
      word.fword = fword_t'(fword);
      word.mfas  = mfas_t'(frame);
    end
    rx_word    <= word;
    align.oof  <= !in_frame;
    one_second <= strobe;
    @(posedge clk);
  endtask

  // Random gaps, line stops past the idle timer, losses of frame and candidate
  // restarts, with random strobes
  task automatic random_line(input int unsigned words);
    int unsigned fword;
    int unsigned frame;
    fword = 0;
    frame = 0;
    for (int unsigned count = 0; count < words; count++) begin
      int unsigned dice;
      dice = $urandom_range(999, 0);
      if (dice < 3) begin
        repeat ($urandom_range(2500, 300)) send_word(1'b0, 0, 0, $urandom_range(999, 0) == 0);
      end else if (dice < 5) begin
        in_frame = 1'b0;
      end else if (dice < 6) begin
        in_frame   = 1'b0;
        skip_word0 = 1'b1;
        fword      = 0;
      end else if (dice < 150) begin
        send_word(1'b0, 0, 0, 1'b0);
      end
      send_word(1'b1, fword, frame, $urandom_range(299, 0) == 0);
      fword++;
      if (fword == FRAME_WORDS) begin
        fword = 0;
        frame++;
      end
    end
    send_word(1'b0, 0, 0, 1'b0);
  endtask

  task automatic send_frames(input int unsigned frames, input bit idle_gap, input bit random_gaps);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      for (int unsigned fword = 0; fword < FRAME_WORDS; fword++) begin
        if (idle_gap && frame == 0 && fword == GAP_AFTER_WORD) begin
          repeat (GAP_CYCLES) send_word(1'b0, 0, 0, 1'b0);
        end
        while (random_gaps && $urandom_range(
            7, 0
        ) == 0) begin
          send_word(1'b0, 0, 0, 1'b0);
        end
        send_word(1'b1, fword, frame, $urandom_range(499, 0) == 0);
      end
    end
    send_word(1'b0, 0, 0, 1'b0);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    in_frame   = 1'b0;
    skip_word0 = 1'b0;
    send_word(1'b0, 0, 0, 1'b0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // The line stops before word stop_word of the first frame and resumes so that the
  // word arrives offset cycles after the idle timer has run out, the second time for a
  // strobe in the stop. With the stop before a row's word 0, the pass or the tail of the
  // abandoned frame is running when that row is captured.
  task automatic stop_and_resume(input int unsigned stop_word, input strobe_e strobe,
                                 input int unsigned offset);
    longint row1_cycle;
    longint resume_cycle;
    apply_reset();
    send_word(1'b0, 0, 0, strobe == STROBE_BEFORE);
    row1_cycle   = cycle;
    resume_cycle = row1_cycle + longint'(IDLE_PASS_CYCLES + offset);
    if (strobe == STROBE_STOP) begin
      resume_cycle += longint'(IDLE_PASS_CYCLES);
    end
    for (int unsigned fword = 0; fword < stop_word; fword++) begin
      send_word(1'b1, fword, 0, strobe == STROBE_AFTER && fword == 1);
    end
    while (cycle < resume_cycle) begin
      send_word(1'b0, 0, 0,
                strobe == STROBE_STOP
                && cycle == row1_cycle + longint'(IDLE_PASS_CYCLES + STOP_STROBE_DELAY));
    end
    for (int unsigned fword = stop_word; fword < FRAME_WORDS; fword++) begin
      send_word(1'b1, fword, 0, 1'b0);
    end
    for (int unsigned frame = 1; frame <= TRAIL_FRAMES; frame++) begin
      for (int unsigned fword = 0; fword < FRAME_WORDS; fword++) begin
        send_word(1'b1, fword, frame, 1'b0);
      end
    end
    send_word(1'b0, 0, 0, 1'b0);
  endtask

  task automatic sweep(input int unsigned stop_word, input strobe_e strobe);
    for (int unsigned offset = 0; offset < SWEEP_CYCLES; offset++) begin
      stop_and_resume(stop_word, strobe, offset);
    end
  endtask

  // REACHED CASES
  // Counted in the default build, so that each sweep shows it reached its case
  int unsigned passes;
  int unsigned groups_ahead;  // a group launched while a pass or tail still owes slots
  int unsigned pm_holds;  // PM waited for the trails a pass or tail still owes
  int unsigned rows1_waiting;  // cycles a row-1 group waited for a latch to close
  int unsigned tail_slots;
  int unsigned served_after_plain;  // a trail served with overhead after its pass or tail slot
  longint      latch_open_cycle;
  bit          latch_by_frame;
  longint      frame_latch_cycles;  // longest from a latching row-1 capture to counters_latched
  longint      pass_latch_cycles;  // longest from a pass start to counters_latched

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.u_default.u_dut.pass_launch) passes++;
      if (u_harness.u_default.u_dut.frame_take || u_harness.u_default.u_dut.pass_launch) begin
        latch_open_cycle = cycle;
        latch_by_frame   = u_harness.u_default.u_dut.frame_take;
      end
      if (u_harness.u_default.counters_latched) begin
        if (latch_by_frame && cycle - latch_open_cycle > frame_latch_cycles) begin
          frame_latch_cycles = cycle - latch_open_cycle;
        end
        if (!latch_by_frame && cycle - latch_open_cycle > pass_latch_cycles) begin
          pass_latch_cycles = cycle - latch_open_cycle;
        end
      end
      if (u_harness.u_default.u_dut.group_launch && u_harness.u_default.u_dut.owed != '0) begin
        groups_ahead++;
      end
      if (u_harness.u_default.u_dut.slot_go && u_harness.u_default.u_dut.hold_pm
          && u_harness.u_default.u_dut.group_next[SLOT_PM]) begin
        pm_holds++;
      end
      if (u_harness.u_default.u_dut.group_pending_q && u_harness.u_default.u_dut.group_row_q == '0
          && u_harness.u_default.u_dut.latch_open_q) begin
        rows1_waiting++;
      end
      if (u_harness.u_default.u_dut.plain_launch && !u_harness.u_default.u_dut.pass_launch) begin
        tail_slots++;
      end
      if (u_harness.u_default.trail_start && u_harness.u_default.slot.overhead
          && u_harness.u_default.plain[u_harness.u_default.slot.id]) begin
        served_after_plain++;
      end
    end
  end

  function automatic void expect_reached(input string name, input int unsigned count);
    $display("%s: %0d", name, count);
    if (count == 0) $fatal(1, "the test never reached the case: %s", name);
  endfunction

  // The stop falls before word 0 of the row named in the test, row 1 of the next frame
  // for row1
  function automatic int unsigned stop_word(input string name);
    int unsigned row;
    row = 0;
    for (int unsigned index = 0; index + 3 < name.len(); index++) begin
      if (name.substr(index, index + 2) == "row") begin
        row = int'(name.getc(index + 3)) - int'("0");
      end
    end
    if (row < 1 || row > ROWS) $fatal(1, "no row in test name %s", name);
    return (row == 1) ? FRAME_WORDS : (row - 1) * ROW_WORDS;
  endfunction

  function automatic void expect_none(input string name, input int unsigned count);
    $display("%s: %0d", name, count);
    if (count != 0) $fatal(1, "the test reached a case it must not: %s", name);
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cycle        = 0;
    rst_n        = 1'b0;
    rx_word      = '0;
    align        = '0;
    fec_sideband = '0;
    one_second   = 1'b0;
    apply_reset();

    case (test_name)
      "stream": begin
        send_frames(6, 1'b0, 1'b1);
      end
      "random_line": begin
        random_line(40 * FRAME_WORDS);
        $display("passes %0d, groups ahead %0d, PM holds %0d, row-1 waits %0d, tails %0d", passes,
                 groups_ahead, pm_holds, rows1_waiting, tail_slots);
        $display("served after a pass or tail slot %0d", served_after_plain);
      end
      "idle_abandon": begin
        // Latching frame, then a stall past the idle timer before row 2
        send_word(1'b0, 0, 0, 1'b1);
        send_frames(2, 1'b1, 1'b0);
        expect_reached("tail slots", tail_slots);
        expect_reached("served after a tail slot", served_after_plain);
      end
      "stop_row1", "stop_row2", "stop_row3", "stop_row4": begin
        sweep(stop_word(test_name), STROBE_NONE);
        expect_none("passes without a strobe", passes);
        expect_none("tail slots", tail_slots);
      end
      "pass_row2_latch", "pass_row3_latch", "pass_row4_latch": begin
        sweep(stop_word(test_name), STROBE_AFTER);
        expect_reached("passes", passes);
        expect_reached("group ahead of a pass", groups_ahead);
        if (test_name != "pass_row4_latch") begin
          expect_reached("served after a pass slot", served_after_plain);
        end
        if (test_name == "pass_row3_latch") expect_reached("PM held", pm_holds);
      end
      "pass_row1_latch": begin
        sweep(FRAME_WORDS, STROBE_AFTER);
        expect_reached("row-1 group waits for a latching pass", rows1_waiting);
      end
      "strobe_in_stop_row2", "strobe_in_stop_row3": begin
        sweep(stop_word(test_name), STROBE_STOP);
        expect_reached("passes", passes);
        expect_reached("group ahead of a pass", groups_ahead);
        expect_reached("served after a pass slot", served_after_plain);
      end
      "tail_row2", "tail_row3": begin
        sweep(stop_word(test_name), STROBE_BEFORE);
        expect_reached("tail slots", tail_slots);
        expect_reached("group ahead of a tail", groups_ahead);
        expect_reached("served after a tail slot", served_after_plain);
        expect_none("passes", passes);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (100) @(posedge clk);
    $display("longest latch, from the latching row-1 capture %0d, from the pass start %0d cycles",
             frame_latch_cycles, pass_latch_cycles);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
