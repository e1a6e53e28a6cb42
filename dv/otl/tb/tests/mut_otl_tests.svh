// Tests of rules that the other OTL tests leave to chance.

// LATCH WITH ERRORS IN FLIGHT
// A stopped physical lane gives its five positions a FAS, LLM and MFAS error
// once per lane frame period. The strobes place the latch two cycles after the
// errors of the first period, in the cycle of those of the second, one cycle
// before those of the third and two cycles after those of the fourth.
class mut_counter_carry extends alarm_base;
  int     phy;
  longint pulse_cycles[$];  // cycles with an error pulse on a stopped position

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 900_000;
  endfunction

  function bit stopped_pulse();
    for (int q = 0; q < PHY_POSITIONS; q++)
    if (vif.lane_errors[PHY_POSITIONS*phy+q] != '0) return 1;
    return 0;
  endfunction

  task run_to(input longint cycle);
    while (env.cycle < cycle) begin
      env.wait_cycles(1);
      if (stopped_pulse()) pulse_cycles.push_back(env.cycle);
    end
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

  virtual task body();
    longint period = longint'(LANE_FRAME_FRAMES) * FRAME_PERIOD_DEFAULT;
    longint first;
    longint limit;
    phy = $urandom_range(PHY_LANES - 1);
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    strobe_and_check();

    $display("cycle %0d: physical lane %0d stops", env.cycle, phy);
    env.far_end.stop(phy);
    pulse_cycles.delete();
    limit = env.cycle + 2 * period;
    while (pulse_cycles.size() == 0) begin
      run_to(env.cycle + 1);
      if (env.cycle > limit) env.fail("no error pulse from the stopped lane");
    end
    first = pulse_cycles[0];

    // Errors two cycles before the latch cycle
    latch_at(first + 2);
    check_counters();
    expect_latched(1, "the errors of the first stopped period in the latch two cycles later");

    // Errors in the latch cycle
    latch_at(first + period);
    expect_model(pulse_cycles.size() == 2 && pulse_cycles[1] == first + period,
                 "the second stopped period one lane frame period after the first");
    check_counters();
    expect_latched(1, "the errors of the latch cycle in that latch");

    // Errors one cycle after the latch cycle count toward the next latch
    latch_at(first + 2 * period - 1);
    run_to(first + 2 * period);
    expect_model(pulse_cycles.size() == 3 && pulse_cycles[2] == first + 2 * period,
                 "the third stopped period one lane frame period after the second");
    check_counters();
    expect_latched(0, "no errors in the latch one cycle before them");

    // The model counts the third period in the latch before, so this latch is
    // placed close to the fourth, where the model is not compared either
    latch_at(first + 3 * period + 2);
    expect_model(pulse_cycles.size() == 4 && pulse_cycles[3] == first + 3 * period,
                 "the fourth stopped period one lane frame period after the third");
    check_counters();
    expect_latched(2, "the errors of the third and fourth periods in the next latch");
    env.far_end.resume(phy);
    $display("cycle %0d: physical lane %0d resumes", env.cycle, phy);

    wait_lane_frames(1);
    wait_model_aligned(10);
    strobe_and_check();
    env.wait_frames(2);
  endtask
endclass
