// Unit testbench of the reorder and deskew units: tagged lane words with skew and gaps in, rebuilt OTU4 out.

module tb_otl_deskew;
  import bdo_otl_pkg::*;
  import otl_deskew_tb_pkg::*;

  localparam int PERIOD_CYCLES = 467;
  localparam int START_LEAD = 21;  // chunks, the deskew's default
  localparam int LATENCY_LIMIT = 24;  // cycles from the reorder input to otu_rx
  localparam int FRAME_END_LATENCY = 19;  // least latency of the last of 15 words freed at once
  localparam int HISTORY = 16384;  // lane words remembered per lane
  localparam int WATCHDOG_CYCLES = 400000;

  // DUT
  logic                              clk;
  logic                              rst_n;
  lane_word_t        [OTL_LANES-1:0] position_word;
  lane_status_t      [OTL_LANES-1:0] lane_status;
  lane_chunk_t       [OTL_LANES-1:0] chunk;
  logic              [OTL_LANES-1:0] chunk_taken;
  logic                              map_valid;
  logic                              duplicate;
  logic                              period_tick;
  integration_t                      lol_periods;
  skew_t                             high_skew_words;
  logic                              llm_restore;
  otu_word_t                         otu_rx;
  otl_block_status_t                 block_status;
  skew_t             [OTL_LANES-1:0] skew;

  bdo_otl_rx_reorder u_reorder (
      .clk          (clk),
      .rst_n        (rst_n),
      .position_word(position_word),
      .lane_status  (lane_status),
      .chunk_taken  (chunk_taken),
      .chunk        (chunk),
      .map_valid    (map_valid),
      .duplicate    (duplicate)
  );

  bdo_otl_rx_deskew u_deskew (
      .clk            (clk),
      .rst_n          (rst_n),
      .chunk          (chunk),
      .chunk_taken    (chunk_taken),
      .map_valid      (map_valid),
      .duplicate      (duplicate),
      .lane_status    (lane_status),
      .period_tick    (period_tick),
      .lol_periods    (lol_periods),
      .high_skew_words(high_skew_words),
      .llm_restore    (llm_restore),
      .otu_rx         (otu_rx),
      .block_status   (block_status),
      .skew           (skew)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // TESTBENCH STATE
  string test_name;
  int seed;
  int cycle;
  gap_e gap_mode;
  real rate;
  real shared_credit;
  gap_source gaps[PHY_LANES];
  int perm[OTL_LANES];  // logical lane at each position
  int next_index[OTL_LANES];  // next lane word of each logical lane
  int presented[OTL_LANES][HISTORY];  // cycle each lane word went in
  bit lanes_on;
  bit leading[OTL_LANES];  // logical lanes a hold expects at the lead, the others near zero

  // Monitor
  bit locked;
  int expect_frame;
  int expect_word;
  int ready_cycle;
  int words_checked;
  int frames_started;
  int losses;
  int alignments;
  int latency_max;
  bit aligned_seen;
  int aligned_cycle;
  int index_at_start[OTL_LANES];
  bit start_pending;
  int first_word_cycle;
  bit lol_seen;
  int lol_rises;
  int lol_falls;
  int lol_rise_cycle;
  int lol_fall_cycle;
  int ticks;  // period ticks since reset
  bit aligned_before;
  bit high_skew_model;  // R2 from the skews the deskew reports
  bit above_last;  // a skew above the threshold in the cycle before
  bit clear_last;  // every skew at or below the clear level in the cycle before
  bit above_window;  // a skew above the threshold since the window start
  bit clear_window;  // every skew at or below the clear level since then
  bit high_skew_seen;
  int high_skew_rises;
  int high_skew_falls;

  function automatic void fail(string reason);
    $display("FAIL %s at cycle %0d: %s", test_name, cycle, reason);
    $fatal(1, "TEST FAILED: %s", test_name);
  endfunction

  // DRIVER
  // Inputs change at the falling edge, so the rising edge of cycle c samples
  // what was driven in cycle c.
  task automatic drive_lanes();
    bit shared_slot;
    shared_credit += rate;
    shared_slot = shared_credit >= 1.0;
    if (shared_slot) shared_credit -= 1.0;
    for (int p = 0; p < PHY_LANES; p++) begin
      bit valid = gaps[p].next(shared_slot) && lanes_on;
      for (int q = 0; q < PHY_POSITIONS; q++) begin
        int position = PHY_POSITIONS * p + q;
        int lane = perm[position];
        position_word[position] = '0;
        if (valid) begin
          position_word[position] = lane_word(lane, next_index[lane]);
          presented[lane][next_index[lane]%HISTORY] = cycle;
          next_index[lane]++;
        end
      end
    end
  endtask

  function automatic void set_map();
    for (int position = 0; position < OTL_LANES; position++) begin
      lane_status[position] = '0;
      lane_status[position].number = lane_t'(perm[position]);
    end
  endfunction

  // MONITOR
  // The tick in cycle T decides on the skews of the aligned cycles from the
  // previous tick through T-1, and high skew shows the decision in cycle T+1.
  // Here period_tick still holds the previous cycle's tick, so the skews of
  // the last cycle are kept apart until the next check.
  function automatic int clear_words(input int threshold);
    return (threshold < CHUNK_WORDS) ? 0 : threshold - CHUNK_WORDS;
  endfunction

  function automatic void check_high_skew();
    bit any_above = 1'b0;
    bit all_clear = 1'b1;
    for (int l = 0; l < OTL_LANES; l++) begin
      if (int'(skew[l]) > int'(high_skew_words)) any_above = 1'b1;
      if (int'(skew[l]) > clear_words(int'(high_skew_words))) all_clear = 1'b0;
    end
    if (!block_status.aligned) begin
      high_skew_model = 1'b0;
    end else if (period_tick && aligned_before) begin
      if (above_window) high_skew_model = 1'b1;
      else if (clear_window) high_skew_model = 1'b0;
    end
    if (block_status.high_skew != high_skew_model) begin
      fail($sformatf(
           "high skew %0b, expected %0b (threshold %0d, tick in the cycle before %0b)",
           block_status.high_skew,
           high_skew_model,
           high_skew_words,
           period_tick
           ));
    end
    if (block_status.aligned && block_status.high_skew != high_skew_seen && !period_tick) begin
      fail("high skew changed while aligned other than in the cycle after a tick");
    end
    if (block_status.high_skew && !high_skew_seen) high_skew_rises++;
    if (!block_status.high_skew && high_skew_seen) high_skew_falls++;
    high_skew_seen = block_status.high_skew;
    aligned_before = block_status.aligned;

    // A new window starts at each tick and while not aligned
    if (!block_status.aligned) begin
      above_window = 1'b0;
      clear_window = 1'b1;
    end else if (period_tick) begin
      above_window = above_last;
      clear_window = clear_last;
    end else begin
      above_window = above_window || above_last;
      clear_window = clear_window && clear_last;
    end
    above_last = any_above;
    clear_last = all_clear;
  endfunction

  // Each output word must be the next word of the far-end stream, starting
  // with a word 0 after every alignment.
  function automatic int lane_frame(input int lane);
    return next_index[lane] / LANE_FRAME_SHARE;
  endfunction

  function automatic bdo_pkg::word_t expected_word(input int frame, input int word);
    bdo_pkg::word_t data = frame_word(frame, word);
    if (word == 0 && llm_restore) data[bdo_pkg::WORD_BITS-1-8*FAS_LLM_BYTE-:8] = 8'h28;
    return data;
  endfunction

  function automatic int word_complete(input int frame, input int word);
    int latest = -1;
    int lane;
    int index;
    for (int c = 0; c < OTU_WORD_CHUNKS; c++) begin
      chunk_source(frame, word, c, lane, index);
      if (next_index[lane] <= index) return -1;
      if (presented[lane][index%HISTORY] > latest) begin
        latest = presented[lane][index%HISTORY];
      end
    end
    return latest;
  endfunction

  task automatic check_outputs();
    if ($isunknown({otu_rx.valid, otu_rx.sof, block_status})) fail("unknown output");
    if (otu_rx.valid && !block_status.aligned) fail("word while not aligned");
    if (block_status.ool == block_status.aligned) fail("ool is not the inverse of aligned");

    if (block_status.aligned && !aligned_seen) begin
      alignments++;
      aligned_cycle = cycle;
      start_pending = 1'b1;
      for (int l = 0; l < OTL_LANES; l++) index_at_start[l] = next_index[l];
    end
    if (!block_status.aligned && aligned_seen) begin
      losses++;
      locked = 1'b0;
    end
    aligned_seen = block_status.aligned;

    if (block_status.lol && !lol_seen) begin
      lol_rises++;
      lol_rise_cycle = cycle;
    end
    if (!block_status.lol && lol_seen) begin
      lol_falls++;
      lol_fall_cycle = cycle;
    end
    lol_seen = block_status.lol;
    if (!block_status.aligned && (skew != '0 || block_status.high_skew)) begin
      fail("skew reported while not aligned");
    end
    check_high_skew();

    if (!otu_rx.valid) return;

    if (!locked) begin
      int low = lane_frame(0);
      int high = lane_frame(0);
      bit found = 1'b0;
      if (!otu_rx.sof) fail("first word after alignment without sof");
      for (int l = 1; l < OTL_LANES; l++) begin
        if (lane_frame(l) < low) low = lane_frame(l);
        if (lane_frame(l) > high) high = lane_frame(l);
      end
      for (int n = low - 2; n <= high + 1 && !found; n++) begin
        if (n >= 0 && otu_rx.data == expected_word(n, 0)) begin
          found        = 1'b1;
          expect_frame = n;
        end
      end
      if (!found) fail("first word is word 0 of no frame near the lanes");
      locked      = 1'b1;
      expect_word = 0;
      // No word can leave before every lane has its first chunk of the start row
      ready_cycle = 0;
      for (int l = 0; l < OTL_LANES; l++) begin
        int first = expect_frame * LANE_FRAME_SHARE + CHUNK_WORDS - 1;
        if (next_index[l] > first && presented[l][first%HISTORY] > ready_cycle) begin
          ready_cycle = presented[l][first%HISTORY];
        end
      end
      frames_started++;
      if (start_pending) begin
        start_pending = 1'b0;
        first_word_cycle = cycle;
        // Start rule: every lane had written the first chunk of the start row,
        // and none was further ahead than the start lead allows.
        for (int l = 0; l < OTL_LANES; l++) begin
          int first = expect_frame * LANE_FRAME_SHARE;
          if (index_at_start[l] < first + CHUNK_WORDS) begin
            fail($sformatf(
                 "aligned before lane %0d had its first chunk of frame %0d", l, expect_frame));
          end
          if (index_at_start[l] > first + CHUNK_WORDS * (START_LEAD + 1) + 8) begin
            fail($sformatf(
                 "aligned with lane %0d %0d words past the start row", l, index_at_start[l] - first
                 ));
          end
        end
      end
    end

    if (otu_rx.sof != (expect_word == 0))
      fail($sformatf("sof %0b on word %0d", otu_rx.sof, expect_word));
    if (otu_rx.data !== expected_word(expect_frame, expect_word)) begin
      fail($sformatf(
           "word %0d of frame %0d differs\n  dut   %h\n  model %h",
           expect_word,
           expect_frame,
           otu_rx.data,
           expected_word(
               expect_frame, expect_word
           )
           ));
    end

    // Latency from the cycle in which this word and every earlier one had all
    // their lane words
    begin
      int complete = word_complete(expect_frame, expect_word);
      int latency;
      if (complete < 0) fail("word left before all its lane words went in");
      if (complete > ready_cycle) ready_cycle = complete;
      latency = cycle - ready_cycle;
      if (latency > latency_max) latency_max = latency;
      if (latency > LATENCY_LIMIT) begin
        fail($sformatf(
             "latency %0d cycles on word %0d of frame %0d", latency, expect_word, expect_frame));
      end
    end

    words_checked++;
    expect_word++;
    if (expect_word == FRAME_WORDS) begin
      expect_word = 0;
      expect_frame++;
    end
  endtask

  // TEST SETUP
  task automatic setup(input gap_e mode, input real line_rate, input int first_frame,
                       input bit shuffle);
    gap_mode      = mode;
    rate          = line_rate;
    shared_credit = 0.0;
    for (int p = 0; p < PHY_LANES; p++) gaps[p] = new(mode, line_rate);
    for (int position = 0; position < OTL_LANES; position++) perm[position] = position;
    if (shuffle) begin
      for (int position = OTL_LANES - 1; position > 0; position--) begin
        int other = $urandom_range(position, 0);
        int keep = perm[position];
        perm[position] = perm[other];
        perm[other]    = keep;
      end
    end
    for (int l = 0; l < OTL_LANES; l++) begin
      next_index[l] = first_frame * LANE_FRAME_SHARE + 200;
      leading[l]    = 1'b0;
    end
    set_map();
  endtask

  // Skew in lane words: a positive value puts the lane ahead
  function automatic void set_skew(input int lane, input int words);
    next_index[lane] += words;
  endfunction

  function automatic void random_skew(input int spread);
    int lagging = $urandom_range(OTL_LANES - 1, 0);
    int leading = (lagging + 1 + $urandom_range(OTL_LANES - 2, 0)) % OTL_LANES;
    for (int l = 0; l < OTL_LANES; l++) begin
      if (l == leading) set_skew(l, spread);
      else if (l != lagging) set_skew(l, $urandom_range(spread, 0));
    end
  endfunction

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic run_frames(input int frames);
    run_cycles(frames * PERIOD_CYCLES);
  endtask

  // Until high skew shows the decision of the next tick
  task automatic run_past_tick();
    int target = ticks + 1;
    while (ticks < target) @(posedge clk);
    run_cycles(1);
  endtask

  function automatic void expect_count(input string what, input int seen, input int want);
    if (seen != want) fail($sformatf("%s: %0d, expected %0d", what, seen, want));
  endfunction

  function automatic void expect_words(input int minimum);
    if (words_checked < minimum) fail($sformatf("only %0d words checked", words_checked));
  endfunction

  // TESTS
  task automatic test_stream(input gap_e mode, input real line_rate, input int spread,
                             input int frames);
    setup(mode, line_rate, 17, 1'b1);
    random_skew(spread);
    lanes_on = 1'b1;
    run_frames(frames);
    expect_count("alignments", alignments, 1);
    expect_count("losses", losses, 0);
    expect_words((frames - 4) * FRAME_WORDS);
  endtask

  task automatic test_start_rule(input int lead_words, input bit expect_start);
    lol_periods = integration_t'(8);
    setup(GAP_SHARED, NOMINAL_RATE, 3, 1'b1);
    set_skew($urandom_range(OTL_LANES - 1, 0), lead_words);
    lanes_on = 1'b1;
    run_frames(30);
    expect_count("losses", losses, 0);
    if (expect_start) begin
      expect_count("alignments", alignments, 1);
      expect_words(20 * FRAME_WORDS);
    end else begin
      expect_count("alignments", alignments, 0);
      expect_count("words", words_checked, 0);
      expect_count("LOL declarations", lol_rises, 1);
    end
  endtask

  // One physical lane stops while the block is aligned
  task automatic test_stop(input int stop, input bit expect_loss);
    setup(GAP_JITTER, NOMINAL_RATE, 40, 1'b1);
    random_skew(16);
    lanes_on = 1'b1;
    run_frames(6);
    expect_count("alignments", alignments, 1);
    gaps[$urandom_range(PHY_LANES-1, 0)].stop_cycles = stop;
    run_frames(20);
    if (expect_loss) begin
      int words = words_checked;
      expect_count("losses", losses, 1);
      expect_count("alignments", alignments, 1);
      run_frames(4);
      expect_count("words after the loss", words_checked - words, 0);
    end else begin
      expect_count("losses", losses, 0);
      expect_words(20 * FRAME_WORDS);
    end
  endtask

  // The map breaks for a while: one loss, nothing while it is broken, and the
  // stream again after a new start
  task automatic test_map_break(input bit duplicate_number);
    int position;
    int words;
    setup(GAP_JITTER, NOMINAL_RATE, 9, 1'b1);
    random_skew(32);
    lanes_on = 1'b1;
    run_frames(6);
    expect_count("alignments", alignments, 1);
    position = $urandom_range(OTL_LANES - 2, 0);
    if (duplicate_number) begin
      lane_status[position].number = lane_status[position+1].number;
    end else begin
      lane_status[position].oof = 1'b1;
      lane_status[position].oor = 1'b1;
    end
    run_cycles(3);
    words = words_checked;
    if (block_status.lol != duplicate_number) fail("LOL does not follow the duplicate number");
    run_cycles(2000);
    if (block_status.lol != duplicate_number) fail("LOL does not follow the duplicate number");
    expect_count("words while the map is broken", words_checked - words, 0);
    expect_count("losses", losses, 1);
    set_map();
    run_cycles(3);
    if (block_status.lol) fail("LOL stays after the map is whole again");
    words = words_checked;
    run_frames(10);
    expect_count("alignments", alignments, 2);
    expect_count("losses", losses, 1);
    if (words_checked - words < 6 * FRAME_WORDS) fail("too few words after the new start");
  endtask

  // One logical lane jumps ahead in the far-end sequence, by whole blocks or
  // by one lane word
  task automatic test_jump(input int words_ahead);
    int words;
    setup(GAP_JITTER, NOMINAL_RATE, 11, 1'b1);
    random_skew(24);
    lanes_on = 1'b1;
    run_frames(6);
    expect_count("alignments", alignments, 1);
    next_index[$urandom_range(OTL_LANES-1, 0)] += words_ahead;
    run_cycles(40);
    expect_count("losses", losses, 1);
    words = words_checked;
    run_frames(10);
    expect_count("alignments", alignments, 2);
    expect_count("losses", losses, 1);
    if (words_checked - words < 6 * FRAME_WORDS) fail("too few words after the new start");
  endtask

  task automatic test_restore_off();
    llm_restore = 1'b0;
    test_stream(GAP_JITTER, NOMINAL_RATE, 40, 12);
  endtask

  task automatic test_llm_wrap();
    setup(GAP_JITTER, FAST_RATE, 236, 1'b1);
    random_skew(48);
    lanes_on = 1'b1;
    run_frames(14);
    expect_count("alignments", alignments, 1);
    expect_count("losses", losses, 0);
    if (expect_frame < 241) fail("the stream did not pass the LLM wrap");
  endtask

  // LOL integrates frame periods of OOL and of alignment
  task automatic test_lol_timer();
    int periods = 3;
    lol_periods = integration_t'(periods);
    setup(GAP_SHARED, NOMINAL_RATE, 5, 1'b1);
    run_frames(periods + 2);
    expect_count("LOL declarations", lol_rises, 1);
    if (lol_rise_cycle / PERIOD_CYCLES != periods) begin
      fail($sformatf("LOL declared at cycle %0d, expected in period %0d", lol_rise_cycle, periods));
    end
    lanes_on = 1'b1;
    run_frames(12);
    expect_count("alignments", alignments, 1);
    expect_count("LOL clearings", lol_falls, 1);
    if ((lol_fall_cycle - aligned_cycle) / PERIOD_CYCLES > periods) begin
      fail("LOL cleared late");
    end
    if (lol_fall_cycle - aligned_cycle < (periods - 1) * PERIOD_CYCLES) fail("LOL cleared early");
  endtask

  task automatic test_oollm();
    setup(GAP_SHARED, NOMINAL_RATE, 5, 1'b1);
    lanes_on = 1'b1;
    run_frames(5);
    if (block_status.lol) fail("LOL without a cause");
    lane_status[$urandom_range(OTL_LANES-1, 0)].oollm = 1'b1;
    run_cycles(3);
    if (!block_status.lol) fail("LOL not declared on OOLLM");
    expect_count("losses", losses, 0);
    set_map();
    run_cycles(3);
    if (block_status.lol) fail("LOL stays after OOLLM clears");
  endtask

  // One lane leads the others by 40 lane words
  task automatic test_skew_measure();
    int lane = $urandom_range(OTL_LANES - 1, 0);
    int high_cycles = 0;
    setup(GAP_SHARED, NOMINAL_RATE, 8, 1'b1);
    set_skew(lane, 40);
    high_skew_words = skew_t'(31);
    lanes_on = 1'b1;
    run_frames(4);
    expect_count("alignments", alignments, 1);
    for (int c = 0; c < 4 * PERIOD_CYCLES; c++) begin
      @(negedge clk);
      for (int l = 0; l < OTL_LANES; l++) begin
        int want = (l == lane) ? 40 : 0;
        if (int'(skew[l]) > want + 8 || int'(skew[l]) + 8 < want) begin
          fail($sformatf("lane %0d skew %0d, about %0d expected", l, skew[l], want));
        end
      end
      if (block_status.high_skew) high_cycles++;
    end
    if (high_cycles < 3 * PERIOD_CYCLES) fail("high skew missing above the threshold");
    // The first tick still collects cycles above the old threshold
    high_skew_words = skew_t'(48);
    run_past_tick();
    run_past_tick();
    for (int c = 0; c < 2 * PERIOD_CYCLES; c++) begin
      @(negedge clk);
      if (block_status.high_skew) fail("high skew below the threshold");
    end
  endtask

  // The five lanes of one physical lane lead the others by the threshold, then
  // by one chunk more, one chunk less, two chunks less and the threshold
  // again. The physical lanes drop words to move the lead. With shared gaps
  // the measured skews stay within one chunk of the lead, so every period has
  // a skew above the threshold at a lead of the threshold and one chunk more,
  // none at one chunk less, and only skews at or below the clear level at two
  // chunks less. High skew is then declared once at the threshold, held
  // through one chunk more and less, and cleared once two chunks below. With
  // jitter only the rule itself is checked.
  task automatic test_high_skew_edges(input gap_e mode);
    int threshold = 40;
    int phy = $urandom_range(PHY_LANES - 1, 0);
    setup(mode, NOMINAL_RATE, 12, 1'b1);
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      set_skew(perm[PHY_POSITIONS*phy+q], threshold);
      leading[perm[PHY_POSITIONS*phy+q]] = 1'b1;
    end
    high_skew_words = skew_t'(threshold);
    lanes_on = 1'b1;
    run_frames(4);
    expect_count("alignments", alignments, 1);
    if (gap_mode == GAP_SHARED) expect_count("declarations after alignment", high_skew_rises, 1);

    hold_lead(threshold, 12, 0, 0);
    for (int p = 0; p < PHY_LANES; p++) if (p != phy) gaps[p].skip_words = CHUNK_WORDS;
    hold_lead(threshold + CHUNK_WORDS, 12, 0, 0);
    gaps[phy].skip_words = 2 * CHUNK_WORDS;
    hold_lead(threshold - CHUNK_WORDS, 12, 0, 0);
    gaps[phy].skip_words = CHUNK_WORDS;
    hold_lead(threshold - 2 * CHUNK_WORDS, 6, 0, 1);
    if (gap_mode == GAP_SHARED && block_status.high_skew) begin
      fail("high skew not cleared two chunks below the threshold");
    end
    for (int p = 0; p < PHY_LANES; p++) if (p != phy) gaps[p].skip_words = 2 * CHUNK_WORDS;
    hold_lead(threshold, 12, 1, 0);

    expect_count("alignments", alignments, 1);
    expect_count("losses", losses, 0);
    expect_words(55 * FRAME_WORDS);
    if (gap_mode == GAP_SHARED) begin
      expect_count("declarations", high_skew_rises, 2);
      expect_count("clearings", high_skew_falls, 1);
    end
  endtask

  // One lane leads by 58 lane words and reads 56, 60 or 64 against the
  // default threshold of 63, so every period has a skew above the threshold
  // and cycles with every skew at or below the clear level. High skew is
  // declared once and never cleared, with shared gaps and with jitter.
  task automatic test_high_skew_swing(input gap_e mode);
    int lead = 58;
    int lane = $urandom_range(OTL_LANES - 1, 0);
    setup(mode, NOMINAL_RATE, 14, 1'b1);
    set_skew(lane, lead);
    leading[lane]   = 1'b1;
    high_skew_words = skew_t'(63);
    lanes_on        = 1'b1;
    run_frames(4);
    expect_count("alignments", alignments, 1);
    expect_count("declarations after alignment", high_skew_rises, 1);
    hold_lead(lead, 48, 0, 0);
    if (swing_windows != hold_windows) begin
      fail($sformatf("swings in %0d of %0d periods", swing_windows, hold_windows));
    end
    expect_count("declarations", high_skew_rises, 1);
    expect_count("clearings", high_skew_falls, 0);
    expect_count("losses", losses, 0);
  endtask

  // One physical lane leads by 48 lane words, so every skew stays at or below
  // the clear level of the default threshold. Well inside a period the other
  // lanes drop some words and then the leading lane drops as many, so the lead
  // goes above the threshold for a few tens of cycles. High skew is declared
  // at the next tick and cleared at the one after it.
  task automatic test_high_skew_excursion(input int words);
    int lead = 48;
    int phy = $urandom_range(PHY_LANES - 1, 0);
    int other = (phy + 1) % PHY_LANES;
    int start = $urandom_range(200, 100);  // cycle of the period
    int next_tick;
    bit leader_skips = 1'b0;
    int first_above = -1;
    int last_above = -1;
    int declared = -1;
    setup(GAP_SHARED, NOMINAL_RATE, 16, 1'b1);
    for (int q = 0; q < PHY_POSITIONS; q++) set_skew(perm[PHY_POSITIONS*phy+q], lead);
    high_skew_words = skew_t'(63);
    lanes_on = 1'b1;
    run_frames(4);
    expect_count("alignments", alignments, 1);
    expect_count("declarations before the excursion", high_skew_rises, 0);

    do @(negedge clk); while (cycle % PERIOD_CYCLES != start);
    next_tick = cycle - cycle % PERIOD_CYCLES + PERIOD_CYCLES - 1;
    for (int p = 0; p < PHY_LANES; p++) if (p != phy) gaps[p].skip_words = words;
    while (cycle < next_tick + 2 * PERIOD_CYCLES) begin
      bit above = 1'b0;
      @(negedge clk);
      if (!leader_skips && gaps[other].skip_words == 0) begin
        gaps[phy].skip_words = words;
        leader_skips         = 1'b1;
      end
      for (int l = 0; l < OTL_LANES; l++) if (skew[l] > high_skew_words) above = 1'b1;
      if (above && first_above < 0) first_above = cycle;
      if (above) last_above = cycle;
      if (block_status.high_skew && declared < 0) declared = cycle;
    end
    $display("skew above the threshold from cycle %0d to %0d, tick at %0d, high skew from %0d",
             first_above, last_above, next_tick, declared);
    if (first_above < 0) fail("the skew never went above the threshold");
    if (last_above >= next_tick) fail("the excursion did not end before the next tick");
    if (last_above - first_above > 100) fail("the excursion was not short");
    expect_count("cycle of the declaration", declared, next_tick + 1);
    expect_count("declarations", high_skew_rises, 1);
    expect_count("clearings", high_skew_falls, 1);
    expect_count("losses", losses, 0);
  endtask

  // One period to settle after the step, then the skews of the leading lanes
  // stay near the lead and the others near zero. The windows are those the
  // ticks collect, from the cycle of one tick to the cycle before the next.
  // The crossings are the changes a compare in every cycle would make.
  int hold_windows;
  int above_windows;  // a skew above the threshold in some cycle
  int clear_windows;  // every skew at or below the clear level in every cycle
  int swing_windows;  // a skew above the threshold and a cycle with all at or below

  task automatic hold_lead(input int lead, input int periods, input int rises_want,
                           input int falls_want);
    int tolerance = (gap_mode != GAP_SHARED) ? 5 * CHUNK_WORDS
        : (lead % CHUNK_WORDS == 0) ? CHUNK_WORDS : 2 * CHUNK_WORDS;
    int clear_level = clear_words(int'(high_skew_words));
    int rises = high_skew_rises;
    int falls = high_skew_falls;
    int first_tick;
    int crossings = 0;
    bit above_seen = 1'b0;
    bit window_open = 1'b0;
    bit window_above;
    bit window_clear_cycle;
    bit window_clear;
    run_frames(1);
    first_tick    = ticks;
    hold_windows  = 0;
    above_windows = 0;
    clear_windows = 0;
    swing_windows = 0;
    for (int c = 0; c < periods * PERIOD_CYCLES; c++) begin
      bit above = 1'b0;
      bit clear = 1'b1;
      @(negedge clk);
      if (cycle % PERIOD_CYCLES == PERIOD_CYCLES - 1) begin
        if (window_open) begin
          hold_windows++;
          if (window_above) above_windows++;
          if (window_clear) clear_windows++;
          if (window_above && window_clear_cycle) swing_windows++;
        end
        window_open        = 1'b1;
        window_above       = 1'b0;
        window_clear_cycle = 1'b0;
        window_clear       = 1'b1;
      end
      for (int l = 0; l < OTL_LANES; l++) begin
        int want = leading[l] ? lead : 0;
        if (int'(skew[l]) > want + tolerance || int'(skew[l]) + tolerance < want) begin
          fail($sformatf("lane %0d skew %0d, %0d expected", l, skew[l], want));
        end
        if (skew[l] > high_skew_words) above = 1'b1;
        if (int'(skew[l]) > clear_level) clear = 1'b0;
      end
      window_above       = window_above || above;
      window_clear_cycle = window_clear_cycle || clear;
      window_clear       = window_clear && clear;
      if (c > 0 && above != above_seen) crossings++;
      above_seen = above;
    end
    $display(
        "lead %0d over %0d ticks: %0d crossings, %0d declarations, %0d clearings, high skew %0b",
        lead, ticks - first_tick, crossings, high_skew_rises - rises, high_skew_falls - falls,
        block_status.high_skew);
    $display("  of %0d periods %0d above, %0d swinging, %0d clear", hold_windows, above_windows,
             swing_windows, clear_windows);
    if (gap_mode != GAP_SHARED) return;
    if (lead == int'(high_skew_words) && crossings == 0) begin
      fail("the skew never crossed the threshold");
    end
    if (lead >= int'(high_skew_words) && above_windows != hold_windows) begin
      fail("a period without a skew above the threshold");
    end
    if (lead + tolerance <= int'(high_skew_words) && above_windows != 0) begin
      fail("a skew above the threshold");
    end
    if (lead + tolerance <= clear_level && clear_windows != hold_windows) begin
      fail("a skew above the clear level");
    end
    expect_count($sformatf("declarations at a lead of %0d", lead), high_skew_rises - rises,
                 rises_want);
    expect_count($sformatf("clearings at a lead of %0d", lead), high_skew_falls - falls,
                 falls_want);
  endtask

  // One lane lags all others. At the end of each frame in which it carries
  // block 0, its last chunk of the frame frees 15 words at once (the last row,
  // and the next frame's first row but its last word), and they leave one per
  // cycle. The run covers 20 frame ends, so this lane meets that case.
  task automatic test_lagging_lane(input int lag_words);
    int lane = $urandom_range(OTL_LANES - 1, 0);
    setup(GAP_JITTER, NOMINAL_RATE, 30, 1'b1);
    for (int l = 0; l < OTL_LANES; l++) begin
      if (l != lane) set_skew(l, lag_words);
    end
    lanes_on = 1'b1;
    run_frames(26);
    expect_count("alignments", alignments, 1);
    expect_count("losses", losses, 0);
    expect_words(20 * FRAME_WORDS);
    if (latency_max < FRAME_END_LATENCY) begin
      fail($sformatf("latency at most %0d, so no frame end waited on lane %0d", latency_max, lane));
    end
  endtask

  // The lagging lane's physical lane holds right after the lane presents the
  // last word of a chunk, and then catches up back to back
  task automatic test_lane_hold(input int hold_cycles, input int holds);
    int lane = $urandom_range(OTL_LANES - 1, 0);
    int phy = 0;
    setup(GAP_JITTER, NOMINAL_RATE, 21, 1'b1);
    for (int l = 0; l < OTL_LANES; l++) begin
      if (l != lane) set_skew(l, 20);
    end
    for (int position = 0; position < OTL_LANES; position++) begin
      if (perm[position] == lane) phy = position / PHY_POSITIONS;
    end
    lanes_on = 1'b1;
    run_frames(6);
    expect_count("alignments", alignments, 1);

    // Each hold starts in the cycle after the chunk's last word
    for (int i = 0; i < holds; i++) begin
      run_cycles($urandom_range(600, 200));
      forever begin
        int last;
        @(posedge clk);
        last = next_index[lane] - 1;
        if (last % CHUNK_WORDS == CHUNK_WORDS - 1 && presented[lane][last%HISTORY] == cycle) break;
      end
      gaps[phy].hold_cycles = hold_cycles;
    end

    run_frames(2);
    expect_count("alignments", alignments, 1);
    expect_count("losses", losses, 0);
    expect_words(6 * FRAME_WORDS);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream_zero_skew";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n           = 1'b0;
    position_word   = '0;
    lane_status     = '0;
    period_tick     = 1'b0;
    lol_periods     = integration_t'(2570);
    high_skew_words = skew_t'(200);
    llm_restore     = 1'b1;
    lanes_on        = 1'b0;
    locked          = 1'b0;
    aligned_seen    = 1'b0;
    start_pending   = 1'b0;
    lol_seen        = 1'b0;
    lol_rises       = 0;
    lol_falls       = 0;
    ticks           = 0;
    aligned_before  = 1'b0;
    high_skew_model = 1'b0;
    above_last      = 1'b0;
    clear_last      = 1'b1;
    above_window    = 1'b0;
    clear_window    = 1'b1;
    high_skew_seen  = 1'b0;
    high_skew_rises = 0;
    high_skew_falls = 0;
    words_checked   = 0;
    frames_started  = 0;
    losses          = 0;
    alignments      = 0;
    latency_max     = 0;
    setup(GAP_SHARED, NOMINAL_RATE, 0, 1'b0);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "stream_zero_skew": test_stream(GAP_SHARED, NOMINAL_RATE, 0, 16);
      "stream_skew_shared": test_stream(GAP_SHARED, NOMINAL_RATE, 64, 24);
      "stream_skew_jitter": test_stream(GAP_JITTER, NOMINAL_RATE, 64, 24);
      "stream_skew_fast": test_stream(GAP_JITTER, FAST_RATE, 64, 40);
      "stream_back_to_back": test_stream(GAP_BACK_TO_BACK, 1.0, 64, 24);
      "start_inside": test_start_rule(4 * START_LEAD - 4, 1'b1);
      "start_beyond": test_start_rule(4 * START_LEAD + 3, 1'b0);
      "skew_step_inside": test_stop(40, 1'b0);
      "overflow_stop": test_stop(200, 1'b1);
      "map_lane_lost": test_map_break(1'b0);
      "map_duplicate": test_map_break(1'b1);
      "block_jump": test_jump(BLOCK_WORDS);
      "word_slip": test_jump(1);
      "restore_off": test_restore_off();
      "llm_wrap": test_llm_wrap();
      "lol_timer": test_lol_timer();
      "lol_oollm": test_oollm();
      "skew_measure": test_skew_measure();
      "high_skew_edges": test_high_skew_edges(GAP_SHARED);
      "high_skew_edges_jitter": test_high_skew_edges(GAP_JITTER);
      "high_skew_swing": test_high_skew_swing(GAP_SHARED);
      "high_skew_swing_jitter": test_high_skew_swing(GAP_JITTER);
      "high_skew_excursion": test_high_skew_excursion(24);
      "lagging_lane": test_lagging_lane(40);
      "lagging_lane_far": test_lagging_lane(64);
      "lane_hold": test_lane_hold(30, 12);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d words checked, %0d frames started, %0d alignments, %0d losses", words_checked,
             frames_started, alignments, losses);
    $display("latency at most %0d cycles", latency_max);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

  // CLOCKED PROCESSES
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    forever begin
      @(negedge clk);
      if (rst_n) check_outputs();
      drive_lanes();
      period_tick = (cycle % PERIOD_CYCLES) == PERIOD_CYCLES - 1;
      if (period_tick) ticks++;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog expired");
  end

endmodule
