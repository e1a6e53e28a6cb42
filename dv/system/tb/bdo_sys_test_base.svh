// TEST BASE

// A lane alarm or integration edge is registered after the tick that decides
// it. The specification gives no figure, so a few cycles are allowed, far less
// than a frame period. A period tick this close to the edge that starts an
// integration may or may not be counted.
localparam longint EDGE_DELAY_MAX = 4;
localparam longint TICK_AMBIGUITY = 2;

// The framer testbench accepts a framer edge from 8 cycles before to 64 cycles
// after its model's line word, and so do we. Both are well inside a frame.
localparam longint FRAMER_EARLY = 8;
localparam longint FRAMER_LATE = 64;

class bdo_sys_test_base;
  string      name;
  bdo_sys_env env;
  longint     watchdog_cycles = 400_000;
  int         bring_up_frames = 160;
  int         skew_spread_bits;  // largest minus smallest lane skew

  function new(input string name, input virtual bdo_tb_if framer_if,
               input virtual bdo_otl_tb_if otl_if, input bdo_cfg_t framer_cfg);
    this.name = name;
    env = new(framer_if, otl_if, framer_cfg);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    env.verbose = $test$plusargs("verbose");
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    fork
      begin
        env.wait_cycles(watchdog_cycles);
        env.fail($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
      end
    join_none
    env.wait_cycles(3);
    body();
    finish();
  endtask

  // LANES
  // A physical lane permutation with a bit rotation inside each physical lane,
  // and a skew per logical lane from 0 to spread_bytes lane bytes, both ends used.
  function void set_lanes(input int spread_bytes, input bit permute);
    int phy_order[PHY_LANES];
    int rotation [PHY_LANES];
    int lane_at  [OTL_LANES];
    int low_lane;
    int high_lane;
    foreach (phy_order[p]) begin
      phy_order[p] = p;
      rotation[p]  = permute ? $urandom_range(PHY_POSITIONS - 1) : 0;
    end
    if (permute) phy_order.shuffle();
    for (int p = 0; p < PHY_LANES; p++)
    for (int q = 0; q < PHY_POSITIONS; q++)
    lane_at[PHY_POSITIONS*p+q] = PHY_POSITIONS * phy_order[p] + (q + rotation[p]) % PHY_POSITIONS;
    env.lanes.set_map(lane_at);

    skew_spread_bits = 8 * spread_bytes;
    low_lane = $urandom_range(OTL_LANES - 1);
    high_lane = (low_lane + 1 + $urandom_range(OTL_LANES - 2)) % OTL_LANES;
    for (int l = 0; l < OTL_LANES; l++)
      env.lanes.set_skew(l, (l == low_lane) ? 0 : (l == high_lane) ? skew_spread_bits :
                         $urandom_range(skew_spread_bits));
    $display("lane map (logical lane per receive position):%s", env.lanes.map_text());
    if (spread_bytes > 0)
      $display("lane skew spread %0d bits, least delayed lane %0d, most delayed lane %0d",
               skew_spread_bits, low_lane, high_lane);
  endfunction

  // BRING-UP
  // Reset both blocks, program them and start the gearbox slots
  task bring_up();
    env.reset(8);
    env.wait_cycles(2);
    env.program_framer();
    env.program_otl();
    env.slots_enable = 1;
    $display("cycle %0d: slots start, OTL TX_LATENCY %0d", env.cycle, env.otl_tx_latency());
    wait_settled(bring_up_frames);
  endtask

  // Both blocks clean for two frame periods
  task wait_settled(input int max_frames);
    longint limit = env.cycle + longint'(max_frames) * FRAME_PERIOD_DEFAULT;
    longint since = env.cycle;
    while (env.cycle - since < 2 * FRAME_PERIOD_DEFAULT) begin
      env.wait_cycles(1);
      if (env.clean_problem() != "") since = env.cycle;
      if (env.cycle > limit)
        env.fail($sformatf("chain not clean after %0d frames: %s (%s)", max_frames,
                           env.clean_problem(), env.status_text()));
    end
    $display("cycle %0d: chain clean, %s", env.cycle, env.status_text());
  endtask

  // CLEAN RUN
  // After a latch that discards the counts of the bring-up, every strobe
  // latches zero counts in both blocks, the probes stay clean in every cycle,
  // and every word on otu_rx and client_rx is checked.
  longint clean_client_words;
  longint clean_otu_words;

  task clean_run(input int intervals, input int interval_frames);
    open_clean();
    for (int i = 1; i <= intervals; i++) clean_interval(i * interval_frames, interval_frames);
    close_clean(intervals * interval_frames);
  endtask

  task open_clean();
    clean_client_words = env.client_words_checked;
    clean_otu_words = env.otu_words_checked;
    wait_settled(bring_up_frames);
    env.clear_sticky();
    env.strobe_and_wait();
    env.check_counts(0, "of the latch that opens the clean run");
    env.require_clean = 1;
  endtask

  task clean_interval(input int frames_so_far, input int frames);
    env.wait_frames(frames);
    env.strobe_and_wait();
    env.check_counts(1, $sformatf("after %0d clean frames", frames_so_far));
  endtask

  task close_clean(input int frames);
    longint client_words = env.client_words_checked - clean_client_words;
    longint otu_words = env.otu_words_checked - clean_otu_words;
    longint needed = longint'(frames) * FRAME_WORDS;
    env.check_status_clean();
    env.check_sticky_clean();
    env.require_clean = 0;
    $display("cycle %0d: clean run checked %0d client_rx and %0d otu_rx words", env.cycle,
             client_words, otu_words);
    if (client_words < needed || otu_words < needed)
      env.fail($sformatf("the clean run needs %0d words at both points", needed));
    report_skew();
  endtask

  task report_skew();
    logic [31:0] value;
    string       text = "";
    for (int s = 0; s < OTL_LANES; s++) begin
      env.otl_apb.read(otl_position_reg(OTL_REG_LANE_SKEW, s), value);
      text = {text, $sformatf(" %0d", value[7:0])};
    end
    $display("LANE_SKEW per position, lane words:%s", text);
  endtask

  // PREDICTION CHECKS
  function void expect_in(input string what, input longint seen, input longint low,
                          input longint high);
    if (seen == NEVER || seen < low || seen > high)
      env.fail($sformatf("%s at cycle %0d, expected from %0d to %0d", what, seen, low, high));
    $display("%s at cycle %0d, expected from %0d to %0d", what, seen, low, high);
  endfunction

  // An integrating timer that starts at the edge of cycle start declares at its
  // count-th period tick
  function void expect_integration(input string what, input longint seen, input longint start,
                                   input int count);
    longint low = env.recorder.tick_after(start - TICK_AMBIGUITY - 1, count);
    longint high = env.recorder.tick_after(start + TICK_AMBIGUITY, count);
    if (low == NEVER || high == NEVER)
      env.fail($sformatf("%s: %0d period ticks after cycle %0d are not recorded", what, count,
                         start));
    expect_in(what, seen, low, high + EDGE_DELAY_MAX);
  endfunction

  function void expect_edges(input int id, input longint from, input longint to, input int count);
    int seen = env.recorder.edge_count(id, from, to);
    if (seen != count)
      env.fail($sformatf("%s changed %0d times from cycle %0d to %0d, expected %0d",
                         signal_name(id), seen, from, to, count));
  endfunction

  // Frame boundaries are taken from client_rx sof, which lies a few cycles
  // from the framer edge that the same boundary decides
  function void expect_frames(input string what, input longint start, input longint seen,
                              input int frames);
    int boundaries;
    if (seen == NEVER) env.fail($sformatf("%s not seen", what));
    boundaries = env.recorder.sof_count(start - 32, seen + 32);
    if (boundaries != frames)
      env.fail($sformatf("%s at cycle %0d after %0d frame boundaries, expected %0d", what, seen,
                         boundaries, frames));
    $display("%s at cycle %0d, frame boundary %0d as expected", what, seen, boundaries);
  endfunction

  virtual task finish();
    env.check_events_since_reset();
    $display("%0d client requests, %0d line_tx words, %0d lane_tx words", env.requests,
             env.line_tx_words, env.lane_tx_words);
    $display("checked %0d otu_rx words from %0d alignments, %0d client_rx words in %0d frames",
             env.otu_words_checked, env.otu_starts, env.client_words_checked,
             env.client_frames_checked);
    $display("both blocks held clean in every one of %0d checked cycles", env.clean_cycles);
    $display("TEST PASSED: %s", name);
    $finish;
  endtask
endclass
