// Tests of rules that the other OTL tests leave to chance.

// LATCH WITH ERRORS IN FLIGHT
// A stopped physical lane gives its five positions a FAS, LLM and MFAS error
// once per lane frame period. The strobes place the latch two cycles after the
// errors of the first period, in the cycle of those of the second, one cycle
// before those of the third and two cycles after those of the fourth. Every
// latch is also compared with the model's.
class mut_counter_carry extends alarm_latch_stop;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  virtual task body();
    longint first;
    phy = $urandom_range(PHY_LANES - 1);
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    strobe_and_check();

    stop_until_first_pulse();
    first = first_pulse;

    // Errors two cycles before the latch cycle
    latch_at(first + 2);
    check_latch(1, "the errors of the first stopped period in the latch two cycles later");

    // Errors in the latch cycle
    latch_at(first + period);
    expect_model(pulse_cycles.size() == 2 && pulse_cycles[1] == first + period,
                 "the second stopped period one lane frame period after the first");
    check_latch(1, "the errors of the latch cycle in that latch");

    // Errors one cycle after the latch cycle count toward the next latch
    latch_at(first + 2 * period - 1);
    run_to(first + 2 * period + 1);
    expect_model(pulse_cycles.size() == 3 && pulse_cycles[2] == first + 2 * period,
                 "the third stopped period one lane frame period after the second");
    check_latch(0, "no errors in the latch one cycle before them");

    latch_at(first + 3 * period + 2);
    expect_model(pulse_cycles.size() == 4 && pulse_cycles[3] == first + 3 * period,
                 "the fourth stopped period one lane frame period after the third");
    check_latch(2, "the errors of the third and fourth periods in the next latch");
    env.far_end.resume(phy);
    $display("cycle %0d: physical lane %0d resumes", env.cycle, phy);

    wait_lane_frames(1);
    wait_model_aligned(10);
    strobe_and_check();
    env.wait_frames(2);
  endtask
endclass
