// TEST BASE

class bdo_otl_test_base;
  string                name;
  bdo_otl_env           env;
  virtual bdo_otl_tb_if vif;
  longint               watchdog_cycles = 2_000_000;
  int unsigned          short_periods   = 40;  // integration counts of the short tests
  int                   min_rx_words    = 1;  // checked otu_rx words a pass needs
  int                   min_tx_words    = 0;  // checked lane_tx words a pass needs

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    this.name = name;
    this.vif = vif;
    env = new(vif, cfg);
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    env.verbose = $test$plusargs("verbose");
    env.rx_sb.verbose = env.verbose;
    // Debug only: measures beyond the bound, never used in the test list
    void'($value$plusargs("latency_bound=%d", env.rx_sb.latency_bound));
  endfunction

  // Gap patterns of every physical lane from the plusargs, for debugging
  function void apply_gap_plusargs();
    string gap_name;
    int    ppm;
    if ($value$plusargs("gap=%s", gap_name))
      for (int p = 0; p < PHY_LANES; p++) env.far_end.gap[p].mode = gap_mode_from_name(gap_name);
    if ($value$plusargs("ppm=%d", ppm))
      for (int p = 0; p < PHY_LANES; p++) env.far_end.gap[p].ppm = ppm;
  endfunction

  // The default body aligns with short integrations and checks 30 frames
  virtual task body();
    env.set_integration(short_periods);
    wait_aligned(80);
    env.wait_frames(30);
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
    restart(8);
    body();
    finish();
  endtask

  // Reset, start the far end at a random lane word and program the configuration
  task restart(input longint low_cycles, input bit configure = 1);
    env.reset(low_cycles);
    env.far_end.start($urandom_range(4 * FRAME_LANE_WORDS));
    env.start_tx_source();
    env.wait_cycles(2);
    if (configure) env.apply_ctrl();
  endtask

  task wait_aligned(input int max_frames);
    longint limit = env.cycle + longint'(max_frames) * FRAME_PERIOD_DEFAULT;
    while (!vif.block_status.aligned) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("block not aligned after %0d frames", max_frames));
    end
    if (env.verbose) $display("cycle %0d: aligned", env.cycle);
  endtask

  task wait_words(input longint count, input int max_frames);
    longint target = env.rx_sb.words_checked + count;
    longint limit = env.cycle + longint'(max_frames) * FRAME_PERIOD_DEFAULT;
    while (env.rx_sb.words_checked < target) begin
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("fewer than %0d otu_rx words in %0d frames", count, max_frames));
    end
  endtask

  task start_slots();
    env.tx_slots = 1;
  endtask

  function void expect_that(input bit condition, input string what);
    if (!condition) env.fail(what);
  endfunction

  virtual task finish();
    if (env.rx_sb.words_checked < min_rx_words)
      env.fail($sformatf("%0d otu_rx words checked, the test needs %0d", env.rx_sb.words_checked,
                         min_rx_words));
    if (env.lane_tx_data_checked < min_tx_words)
      env.fail($sformatf("%0d lane_tx words checked, the test needs %0d",
                         env.lane_tx_data_checked, min_tx_words));
    env.finish(name);
  endtask
endclass
