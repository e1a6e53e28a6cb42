// SYSTEM TESTS

// A clean chain, with straight lanes or with about 100 lane bytes of skew and
// a lane permutation
class system_clean extends bdo_sys_test_base;
  int intervals = 3;
  int interval_frames = 16;

  function new(input string name, input virtual bdo_tb_if framer_if,
               input virtual bdo_otl_tb_if otl_if, input bdo_cfg_t framer_cfg);
    super.new(name, framer_if, otl_if, framer_cfg);
    void'($value$plusargs("intervals=%d", intervals));
  endfunction

  virtual task body();
    if (name == "system_clean_skew") set_lanes(100, 1);
    else set_lanes(0, 0);
    bring_up();
    clean_run(intervals, interval_frames);
  endtask
endclass

// One physical lane is cut, long enough for its positions to reach LOF, and
// then restored. Both blocks must enter their defects in the predicted frame,
// recover, and carry a clean stream again.
class system_lane_cut extends bdo_sys_test_base;
  int     phy;
  longint cut;  // last cycle in which the lane is driven as before
  longint restore;
  longint lane_last;  // last valid word on the cut lane
  longint line_last;  // last valid line_rx word of the framer before the restore

  function new(input string name, input virtual bdo_tb_if framer_if,
               input virtual bdo_otl_tb_if otl_if, input bdo_cfg_t framer_cfg);
    super.new(name, framer_if, otl_if, framer_cfg);
    watchdog_cycles = 600_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  virtual task body();
    set_lanes(100, 1);
    bring_up();
    clean_run(1, 6);
    cut_lane();
    check_cut();
    recover();
    clean_run(2, 6);
  endtask

  // The stopped positions reach OOF at their fifth stopped period and LOF
  // after the lane integration, and the lane stays cut a little longer.
  task cut_lane();
    longint hold_until;

    // A random moment, so the banks hold a different fill at each seed
    env.wait_cycles($urandom_range(2 * FRAME_PERIOD_DEFAULT));
    phy = $urandom_range(PHY_LANES - 1);
    env.lanes.stop(phy);
    cut = env.cycle;
    lane_last = env.last_lane_valid[phy];
    $display("cycle %0d: physical lane %0d cut, its last word in cycle %0d", cut, phy, lane_last);
    hold_until = lane_last + 5 * LANE_FRAME_CYCLES +
                 longint'(env.lane_periods + 3) * FRAME_PERIOD_DEFAULT;
    env.wait_cycles(hold_until - env.cycle);
    check_cut_registers();
    env.lanes.resume(phy);
    restore = env.cycle;
    line_last = env.last_line_valid;
    $display("cycle %0d: physical lane %0d restored, last framer line word in cycle %0d", restore,
             phy, line_last);
  endtask

  task check_cut_registers();
    logic [31:0] tcm_remove = '0;
    for (int level = 1; level <= int'(env.framer_cfg.tcm_levels); level++)
      tcm_remove[7+level] = 1'b1;
    env.expect_framer_register(REG_ALIGN_STATUS, '1, 32'hF, "ALIGN_STATUS with the lane cut");
    env.expect_framer_register(REG_ACTION_STATUS, '1, tcm_remove | 32'h3,
                               "ACTION_STATUS with the lane cut");
    env.expect_otl_register(OTL_REG_BLOCK_STATUS, '1, 32'h6, "BLOCK_STATUS with the lane cut");
    for (int s = 0; s < OTL_LANES; s++)
      env.expect_otl_register(
          otl_position_reg(OTL_REG_LANE_STATUS, s), '1,
          (s / PHY_POSITIONS == phy) ? 32'h0000_003F :
          32'h0000_8080 | (32'(env.lanes.source[s]) << OTL_LANE_NUMBER_LSB),
          $sformatf("LANE_STATUS of position %0d with the lane cut", s));
  endtask

  // PREDICTIONS FOR THE CUT
  function void check_cut();
    bdo_sys_recorder record = env.recorder;
    longint ool_bound;
    longint ool;
    longint stop_tick[$];
    longint fifth;

    // The reader stalls on the missing lane while the other lanes fill their
    // banks, and the alignment is lost once a lane would overwrite a row not
    // yet read. The fill at the cut is not known, so the bound is a full bank
    // (16 blocks of every lane) plus the skew spread and the gap lag, at the
    // lane word rate, and the receive latency.
    ool_bound = ((DESKEW_BLOCKS * BLOCK_WORDS + skew_spread_bits / LANE_WORD_BITS + 4) *
                 FRAME_PERIOD_DEFAULT + FRAME_WORDS - 1) / FRAME_WORDS + 40;
    ool = record.first_edge(OTL_OOL, 1, cut);
    expect_in("OTL OOL", ool, lane_last + 1, lane_last + ool_bound);
    expect_edges(OTL_OOL, cut, restore, 1);
    expect_edges(OTL_ALIGNED, cut, restore, 1);
    expect_integration("OTL LOL", record.first_edge(OTL_LOL, 1, cut), ool, env.lol_periods);
    expect_edges(OTL_LOL, cut, restore, 1);

    // Stopped periods of the cut lane, counted from its last word
    foreach (record.stop_ticks[phy][i])
    if (record.stop_ticks[phy][i] > lane_last && record.stop_ticks[phy][i] < restore)
      stop_tick.push_back(record.stop_ticks[phy][i]);
    if (stop_tick.size() < 5)
      env.fail($sformatf("%0d stopped periods on physical lane %0d, five expected",
                         stop_tick.size(), phy));
    for (int k = 1; k <= 5; k++)
      expect_in($sformatf("stopped period %0d of physical lane %0d", k, phy), stop_tick[k-1],
                lane_last + k * LANE_FRAME_CYCLES, lane_last + k * LANE_FRAME_CYCLES +
                EDGE_DELAY_MAX);
    fifth = stop_tick[4];

    // The fifth period is the fifth FAS, LLM and MFAS error and the fifth
    // lane frame without the accepted number
    for (int s = PHY_POSITIONS * phy; s < PHY_POSITIONS * (phy + 1); s++) begin
      longint oof = record.first_edge(lane_signal(s, LANE_OOF), 1, cut);
      longint oor = record.first_edge(lane_signal(s, LANE_OOR), 1, cut);
      expect_in($sformatf("position %0d OOF", s), oof, fifth, fifth + EDGE_DELAY_MAX);
      expect_in($sformatf("position %0d OOR", s), oor, fifth, fifth + EDGE_DELAY_MAX);
      expect_in($sformatf("position %0d OOLLM", s),
                record.first_edge(lane_signal(s, LANE_OOLLM), 1, cut), fifth,
                fifth + EDGE_DELAY_MAX);
      expect_in($sformatf("position %0d OOMFAS", s),
                record.first_edge(lane_signal(s, LANE_OOMFAS), 1, cut), fifth,
                fifth + EDGE_DELAY_MAX);
      expect_integration($sformatf("position %0d LOF", s),
                         record.first_edge(lane_signal(s, LANE_LOF), 1, cut), oof,
                         env.lane_periods);
      expect_integration($sformatf("position %0d LOR", s),
                         record.first_edge(lane_signal(s, LANE_LOR), 1, cut), oor,
                         env.lane_periods);
      for (int alarm = 0; alarm < LANE_ALARMS; alarm++)
        expect_edges(lane_signal(s, alarm), cut, restore, 1);
    end
    for (int s = 0; s < OTL_LANES; s++)
    if (s / PHY_POSITIONS != phy)
      for (int alarm = 0; alarm < LANE_ALARMS; alarm++)
        expect_edges(lane_signal(s, alarm), cut, restore, 0);

    // The framer counts every 467 cycles without a line word as a frame with
    // FAS and MFAS wrong. The fifth such period declares OOF and OOM and is
    // also the first frame counted by the dLOF and dLOM integrations, as in
    // the framer's reference model.
    expect_in("framer OOF", record.first_edge(FRAMER_OOF, 1, cut),
              line_last + 5 * FRAME_PERIOD_DEFAULT - FRAMER_EARLY,
              line_last + 5 * FRAME_PERIOD_DEFAULT + FRAMER_LATE);
    expect_in("framer OOM", record.first_edge(FRAMER_OOM, 1, cut),
              line_last + 5 * FRAME_PERIOD_DEFAULT - FRAMER_EARLY,
              line_last + 5 * FRAME_PERIOD_DEFAULT + FRAMER_LATE);
    expect_in("framer dLOF", record.first_edge(FRAMER_LOF, 1, cut),
              line_last + longint'(4 + env.lof_frames) * FRAME_PERIOD_DEFAULT - FRAMER_EARLY,
              line_last + longint'(4 + env.lof_frames) * FRAME_PERIOD_DEFAULT + FRAMER_LATE);
    expect_in("framer dLOM", record.first_edge(FRAMER_LOM, 1, cut),
              line_last + longint'(4 + env.lom_frames) * FRAME_PERIOD_DEFAULT - FRAMER_EARLY,
              line_last + longint'(4 + env.lom_frames) * FRAME_PERIOD_DEFAULT + FRAMER_LATE);
    for (int id = int'(FRAMER_OOF); id <= int'(FRAMER_LOM); id++) expect_edges(id, cut, restore, 1);
  endfunction

  // RECOVERY
  // The resumed positions find a lane FAS within a lane frame and confirm it
  // one lane frame later, and the reader then starts at a frame boundary.
  task recover();
    longint limit = restore + 2 * LANE_FRAME_CYCLES + 3 * FRAME_PERIOD_DEFAULT;
    while (!env.otl_if.block_status.aligned) begin
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("OTL block not aligned again %0d cycles after the restore",
                           limit - restore));
    end
    $display("cycle %0d: OTL block aligned again", env.cycle);
    wait_settled(bring_up_frames);
    check_recovery();
  endtask

  function void check_recovery();
    bdo_sys_recorder record = env.recorder;
    longint aligned = record.first_edge(OTL_ALIGNED, 1, restore);
    longint oollm_clear = aligned;
    longint lol_low;
    longint lol_high;
    longint framer_in_frame;
    longint framer_in_multiframe;

    // Lane alarms of the resumed positions clear by the lane integrations
    for (int s = PHY_POSITIONS * phy; s < PHY_POSITIONS * (phy + 1); s++) begin
      longint in_frame = record.first_edge(lane_signal(s, LANE_OOF), 0, restore);
      longint in_recovery = record.first_edge(lane_signal(s, LANE_OOR), 0, restore);
      expect_in($sformatf("position %0d in frame", s), in_frame, restore + 1, aligned);
      expect_in($sformatf("position %0d in recovery", s), in_recovery, in_frame, aligned);
      expect_integration($sformatf("position %0d LOF clear", s),
                         record.first_edge(lane_signal(s, LANE_LOF), 0, restore), in_frame,
                         env.lane_periods);
      expect_integration($sformatf("position %0d LOR clear", s),
                         record.first_edge(lane_signal(s, LANE_LOR), 0, restore), in_recovery,
                         env.lane_periods);
    end

    // LOL clears once the timer has seen lol_periods aligned periods and no lane is in OOLLM
    for (int s = 0; s < OTL_LANES; s++) begin
      longint clear = record.first_edge(lane_signal(s, LANE_OOLLM), 0, restore);
      if (clear != NEVER && clear > oollm_clear) oollm_clear = clear;
    end
    lol_low = record.tick_after(aligned - TICK_AMBIGUITY - 1, env.lol_periods);
    lol_high = record.tick_after(aligned + TICK_AMBIGUITY, env.lol_periods);
    if (oollm_clear > lol_low) lol_low = oollm_clear;
    if (oollm_clear > lol_high) lol_high = oollm_clear;
    expect_in("OTL LOL clear", record.first_edge(OTL_LOL, 0, restore), lol_low,
              lol_high + EDGE_DELAY_MAX);

    // The first otu_rx word is a frame start, so the framer confirms one frame
    // later. dLOF and dLOM clear at the lof_frames-th and lom_frames-th frame
    // boundary in frame and in multiframe, counting the one that declares it.
    framer_in_frame = record.first_edge(FRAMER_OOF, 0, restore);
    framer_in_multiframe = record.first_edge(FRAMER_OOM, 0, restore);
    expect_in("framer in frame", framer_in_frame, aligned, aligned + 3 * FRAME_PERIOD_DEFAULT);
    expect_in("framer in multiframe", framer_in_multiframe, framer_in_frame,
              framer_in_frame + 2 * FRAME_PERIOD_DEFAULT);
    expect_frames("framer dLOF clear", framer_in_frame,
                  record.first_edge(FRAMER_LOF, 0, restore), env.lof_frames);
    expect_frames("framer dLOM clear", framer_in_multiframe,
                  record.first_edge(FRAMER_LOM, 0, restore), env.lom_frames);
  endfunction
endclass

`include "tests/system_latency.svh"

// A test name selects its class
function automatic bdo_sys_test_base create_test(input string name,
                                                 input virtual bdo_tb_if framer_if,
                                                 input virtual bdo_otl_tb_if otl_if,
                                                 input bdo_cfg_t framer_cfg);
  case (name)
    "system_clean", "system_clean_skew": begin
      system_clean test = new(name, framer_if, otl_if, framer_cfg);
      return test;
    end
    "system_lane_cut": begin
      system_lane_cut test = new(name, framer_if, otl_if, framer_cfg);
      return test;
    end
    "system_latency_change", "system_latency_lossless": begin
      system_latency test = new(name, framer_if, otl_if, framer_cfg);
      return test;
    end
    default: return null;
  endcase
endfunction
