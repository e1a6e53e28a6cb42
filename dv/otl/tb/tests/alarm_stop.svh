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

// LATCHES AROUND STOPPED PERIODS
// A stopped physical lane gives each of its five positions one FAS, LLM and
// MFAS error per lane frame period, until the fifth takes them out of frame.
// The errors of a stopped period pulse at one fixed offset from the model's
// period, so a latch placed next to them is compared with the model's latch as
// well as with the pulses. Each round places its latches from two cycles
// before to two cycles after the pulses of the five periods.
class alarm_latch_stop extends alarm_base;
  int phy;
  longint pulse_cycles[$];  // cycles with an error pulse on a stopped position
  longint period = longint'(LANE_FRAME_FRAMES) * FRAME_PERIOD_DEFAULT;
  bit watching;
  longint first_pulse;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 900_000;
  endfunction

  function bit stopped_pulse();
    for (int q = 0; q < PHY_POSITIONS; q++)
    if (vif.lane_errors[PHY_POSITIONS*phy+q] != '0) return 1;
    return 0;
  endfunction

  // Pulses are also collected while the counters are read back
  task watch_pulses();
    if (watching) return;
    watching = 1;
    fork
      forever begin
        env.wait_cycles(1);
        if (stopped_pulse()) pulse_cycles.push_back(env.cycle);
      end
    join_none
  endtask

  task run_to(input longint cycle);
    while (env.cycle < cycle) env.wait_cycles(1);
  endtask

  // The strobe goes out in the cycle after the request and latches one cycle later
  task latch_at(input longint cycle);
    if (env.cycle > cycle - 2) env.fail($sformatf("test timing: cycle %0d has passed", cycle - 2));
    run_to(cycle - 2);
    env.strobes_requested++;
    run_to(cycle + 1);
    if (alarms.latch_cycles.size() == 0 || alarms.latch_cycles[$] != cycle)
      env.fail($sformatf("test timing: no latch in cycle %0d", cycle));
  endtask

  function void expect_latched(input int count, input string what);
    for (int q = 0; q < PHY_POSITIONS; q++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++)
    expect_model(alarms.latched[PHY_POSITIONS*phy+q][k] == count, what);
  endfunction

  // The registers against the pulses and the model, and the model's latch exact
  task check_latch(input int count, input string what);
    check_counters();
    if (!model.latches[$].exact)
      env.fail($sformatf(
               "the model's latch of cycle %0d is not exact (%s)", model.latches[$].cycle, what));
    expect_latched(count, what);
  endtask

  task stop_until_first_pulse();
    longint limit = env.cycle + 2 * period;
    watch_pulses();
    $display("cycle %0d: physical lane %0d stops", env.cycle, phy);
    env.far_end.stop(phy);
    pulse_cycles.delete();
    do begin
      run_to(env.cycle + 1);
      if (env.cycle > limit) env.fail("no error pulse from the stopped lane");
    end while (!stopped_pulse());
    first_pulse = env.cycle;
  endtask

  // Latch k is placed offsets[k] cycles from the pulses of stopped period k
  task round(input int offsets[5]);
    longint first;
    longint latches[5];
    stop_until_first_pulse();
    first = first_pulse;
    for (int k = 0; k < 5; k++) begin
      int count = 0;
      latches[k] = first + k * period + offsets[k];
      latch_at(latches[k]);
      for (int j = 0; j < 5; j++) begin
        longint pulse = first + j * period;
        if (pulse <= latches[k] && (k == 0 || pulse > latches[k-1])) count++;
      end
      check_latch(count, $sformatf(
                  "latch %0d cycles from the pulses of stopped period %0d", offsets[k], k + 1));
    end
    run_to(first + 4 * period + 2);
    expect_model(pulse_cycles.size() == 5, $sformatf(
                 "errors of five stopped periods, seen in cycles %p", pulse_cycles));
    foreach (pulse_cycles[j])
      expect_model(pulse_cycles[j] == first + j * period, $sformatf(
                   "stopped periods one lane frame apart, seen in cycles %p", pulse_cycles));
    env.far_end.resume(phy);
    $display("cycle %0d: physical lane %0d resumes", env.cycle, phy);
    wait_lane_frames(1);
    wait_model_aligned(10);
    strobe_and_check();
  endtask

  virtual task body();
    phy = $urandom_range(PHY_LANES - 1);
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    strobe_and_check();
    round('{2, -1, 1, 0, -2});
    phy = (phy + 1 + $urandom_range(PHY_LANES - 2)) % PHY_LANES;
    round('{2, 1, -1, -2, 0});
    env.wait_frames(2);
  endtask
endclass
