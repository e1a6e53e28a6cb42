// A physical lane stops for three lane frames, then for longer than the integrations, and resumes
class alarm_stop extends alarm_base;
  bit default_counts;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    default_counts  = name == "alarm_stop_default";
    watchdog_cycles = default_counts ? 3_400_000 : 900_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  function bit positions_all(input int phy, input int sig, input bit value);
    for (int q = 0; q < PHY_POSITIONS; q++)
    if (model.lane_alarm(sig, PHY_POSITIONS * phy + q) != value) return 0;
    return 1;
  endfunction

  virtual task body();
    int     phy = $urandom_range(PHY_LANES - 1);
    longint lane_frame_cycles = longint'(LANE_FRAME_FRAMES) * FRAME_PERIOD_DEFAULT;
    int     integration = default_counts ? INTEGRATION_DEFAULT : short_periods;
    int     first = PHY_POSITIONS * phy;
    env.far_end.random_map();
    if (!default_counts) short_integration();
    wait_model_aligned(6);
    strobe_and_check();

    // Three stopped periods keep the positions in frame, and the words lost
    // meanwhile put the lane frames off their place, so they leave frame on
    // two more FAS errors after the lane resumes.
    $display("cycle %0d: physical lane %0d stops for three lane frame periods", env.cycle, phy);
    env.far_end.stop(phy);
    env.wait_cycles(3 * lane_frame_cycles + lane_frame_cycles / 2);
    expect_model(model.stopped_periods[phy] == 3, "three stopped periods");
    expect_model(positions_all(phy, ALARM_OOF, 0), "the stopped positions are still in frame");
    expect_model(!model.block_aligned(), "out of alignment while the lane is stopped");
    strobe_and_check();
    expect_model(
        model.latches[$].count[first][LANE_ERROR_FAS] == 3 &&
                 model.latches[$].count[first][LANE_ERROR_LLM] == 3 &&
                 model.latches[$].count[first][LANE_ERROR_MFAS] == 3,
        "each stopped period latched as one FAS, LLM and MFAS error");
    env.far_end.resume(phy);
    $display("cycle %0d: physical lane %0d resumes", env.cycle, phy);
    wait_lane_frames(1);
    wait_model_aligned(10);
    expect_model(alarms.slot_matched[model.slot_of(ALARM_OOF, first)] >= 3,
                 "the resumed positions left frame and came back");
    strobe_and_check();
    check_status_registers();

    // Long enough for OOF after five stopped periods, then LOF, LOR and LOL
    $display("cycle %0d: physical lane %0d stops past the integrations", env.cycle, phy);
    env.far_end.stop(phy);
    env.wait_cycles(longint'(5 * LANE_FRAME_FRAMES + integration + 40) * FRAME_PERIOD_DEFAULT);
    strobe_and_check();
    expect_model(positions_all(phy, ALARM_OOF, 1) && positions_all(phy, ALARM_LOF, 1
                 ) && positions_all(phy, ALARM_OOR, 1) && positions_all(phy, ALARM_LOR, 1
                 ) && positions_all(phy, ALARM_OOLLM, 1) && model.lol(),
                 "OOF, LOF, OOR, LOR and OOLLM on the stopped positions, and LOL");
    check_status_registers();
    env.far_end.resume(phy);
    $display("cycle %0d: physical lane %0d resumes", env.cycle, phy);
    wait_lane_frames(1);
    wait_model_aligned(8);
    env.wait_cycles(longint'(integration + 20) * FRAME_PERIOD_DEFAULT);
    expect_model(positions_all(phy, ALARM_LOF, 0) && positions_all(phy, ALARM_LOR, 0
                 ) && !model.lol(), "LOF, LOR and LOL cleared");
    strobe_and_check();
    check_status_registers();
  endtask
endclass

// LOL at its default count: one lane without a usable FAS and with good LLMs,
// so no OOLLM and no duplicate hides the integration
class alarm_lol_default extends alarm_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 3_400_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  virtual task body();
    int         lane = $urandom_range(OTL_LANES - 1);
    int         lane_frames = INTEGRATION_DEFAULT / LANE_FRAME_FRAMES + 12;
    logic [7:0] masks                                                      [$];
    env.far_end.random_map();
    wait_model_aligned(6);
    for (int i = 0; i < lane_frames; i++) masks.push_back(8'h10);
    corrupt_lane_frames(lane, 3, masks);
    wait_lane_frames(lane_frames + 1);
    expect_model(model.lol() && !model.duplicate && !model.oollm[env.far_end.position_of(lane)],
                 "LOL from the integration alone");
    check_status_registers();
    wait_model_aligned(6);
    env.wait_cycles(longint'(INTEGRATION_DEFAULT + 20) * FRAME_PERIOD_DEFAULT);
    expect_model(!model.lol(), "LOL cleared");
    check_status_registers();
  endtask
endclass
