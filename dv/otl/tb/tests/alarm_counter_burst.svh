// Error pulses of one kind on one position that come close together.

// TESTS
// A physical lane, or all four, is held so that its stopped periods and an
// errored lane frame (FAS, LLM and MFAS bytes wrong) of one position come a
// few cycles apart. A held lane keeps its words and sends them back to back
// after the hold, so its lane frames keep their place. Every latch is placed
// away from the pulses and must equal the model's latch on every counter.
class alarm_counter_burst extends alarm_base;
  localparam int unsigned SHORT_PERIOD = 5;
  localparam int unsigned SHORTEST_PERIOD = 1;
  localparam longint SERVICE_CYCLES = 184;  // longest wait of a counter for the scanner

  int                 watched = -1;  // position whose pulses are printed
  longint             pulse_log[$];
  longint             stop_cycle;
  longint             decided_cycle;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 1_500_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  // PULSE LOG
  task watch_pulses();
    fork
      forever begin
        env.wait_cycles(1);
        if (watched >= 0 && vif.lane_errors[watched] != '0)
          pulse_log.push_back(env.cycle);
      end
    join_none
  endtask

  function string pulse_text();
    string text = "";
    foreach (pulse_log[i]) text = {text, i > 0 ? ", " : "", $sformatf("%0d", pulse_log[i])};
    return text;
  endfunction

  // STIMULUS
  // Next lane frame of a lane that no position has reached, with its LLM and
  // MFAS wrong, and its FAS check byte too unless fas_good is set
  function longint errored_frame(input int lane, input bit fas_good = 0);
    longint frame = 0;
    chunk_t error;
    for (int s = 0; s < OTL_LANES; s++)
    if (env.far_end.next_word[s] / FRAME_LANE_WORDS > frame)
      frame = env.far_end.next_word[s] / FRAME_LANE_WORDS;
    frame += 2;
    while (env.far_end.frame_llm(frame) % OTL_LANES != lane) frame++;
    if (env.far_end.chunk0_sent.exists(frame) || env.far_end.chunk0_error.exists(frame))
      env.fail($sformatf("test timing: frame %0d is already in use", frame));
    error = (chunk_t'(8'h01) << CHUNK_LLM_LSB) | (chunk_t'(8'h01) << CHUNK_MFAS_LSB);
    if (!fas_good) error |= chunk_t'(8'h01) << (8 * (CHUNK_BITS / 8 - 1 - 3));
    env.far_end.chunk0_error[frame] = error;
    return frame;
  endfunction

  // Until position s has been given every lane word before `word`. The lanes
  // have no bit delay, so each valid cycle gives one word.
  task wait_next_word(input int s, input longint word);
    longint limit = env.cycle + 4 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (env.far_end.next_word[s] < word) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("position %0d did not reach lane word %0d", s, word));
    end
    if (env.far_end.next_word[s] != word)
      env.fail($sformatf("test timing: position %0d passed lane word %0d", s, word));
  endtask

  task hold(input int phys[$]);
    foreach (phys[i]) env.far_end.hold(phys[i]);
  endtask

  task resume(input int phys[$]);
    foreach (phys[i]) env.far_end.resume(phys[i]);
  endtask

  // Until the model has counted `count` stopped periods of a physical lane
  task wait_stops(input int phy, input int count);
    longint limit = env.cycle + longint'(count + 1) * LANE_FRAME_FRAMES * model.frame_period + 64;
    while (model.stopped_periods[phy] < count) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("physical lane %0d: no stopped period", phy));
    end
    stop_cycle = env.cycle;
  endtask

  task wait_decided(input int s, input int counted);
    longint limit = env.cycle + 2 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (model.counted_frames[s] < counted) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("position %0d: errored lane frame not read", s));
    end
    decided_cycle = model.last_decision[s];
  endtask

  // The physical lanes are held just before lane frame word 1 of an errored
  // lane frame of position s, for `stops` stopped periods of the lane of s,
  // and resume `after` cycles after the last. The frame is decided on its
  // word 3, three cycles after the resume.
  task stops_then_errored(input int s, input int phys[$], input int stops, input int after);
    int     phy = s / PHY_POSITIONS;
    longint frame = errored_frame(env.far_end.source[s]);
    int     stopped;
    int     counted;
    longint resumed;
    watched = s;
    pulse_log.delete();

    // The lane frame before the errored one can be decided while we wait for
    // word 1, so the counts are taken at the hold.
    wait_next_word(s, frame * FRAME_LANE_WORDS + 1);
    stopped = model.stopped_periods[phy];
    counted = model.counted_frames[s];
    hold(phys);
    wait_stops(phy, stopped + stops);
    env.wait_cycles(after);
    resume(phys);
    resumed = env.cycle;
    $display("cycle %0d: position %0d resumes %0d cycles after stopped period %0d of cycle %0d",
             resumed, s, after, stops, stop_cycle);
    wait_decided(s, counted + 1);
    expect_model(model.counted_frames[s] == counted + 1 && decided_cycle == resumed + 3,
                 $sformatf("position %0d: the errored lane frame decided 3 cycles after the resume",
                           s));
    expect_model(model.stopped_periods[phy] == stopped + stops, "no further stopped period");
    env.wait_cycles(model.late_cycles + 8);
    $display("cycle %0d: position %0d, %0d stopped periods, the last at cycle %0d, errored lane frame decided %0d cycles later; pulses at cycles %s",
             env.cycle, s, stops, stop_cycle, decided_cycle - stop_cycle, pulse_text());
  endtask

  // The lane frame of position s is decided, and the physical lanes are held
  // from the next cycle for `stops` stopped periods
  task errored_then_stops(input int s, input int phys[$], input int stops);
    int     phy = s / PHY_POSITIONS;
    longint frame = errored_frame(env.far_end.source[s]);
    int     stopped;
    int     counted;
    watched = s;
    pulse_log.delete();

    // Counts taken after word 0, before the errored lane frame is decided
    wait_next_word(s, frame * FRAME_LANE_WORDS + 1);
    stopped = model.stopped_periods[phy];
    counted = model.counted_frames[s];
    wait_next_word(s, frame * FRAME_LANE_WORDS + 4);
    hold(phys);
    decided_cycle = model.last_decision[s];
    expect_model(model.counted_frames[s] == counted + 1 && decided_cycle == env.cycle,
                 $sformatf("position %0d: the errored lane frame decided before the hold", s));
    $display("cycle %0d: position %0d decided its errored lane frame, the lanes stop", env.cycle, s);
    wait_stops(phy, stopped + stops);
    resume(phys);
    env.wait_cycles(model.late_cycles + 8);
    $display("cycle %0d: position %0d, errored lane frame at cycle %0d, %0d stopped periods, the last at cycle %0d; pulses at cycles %s",
             env.cycle, s, decided_cycle, stops, stop_cycle, pulse_text());
  endtask

  // The most pulses one counter can take in a scanner service time. Four
  // stopped periods leave the FAS run at four, the lane frame of position s
  // then has a good FAS and its LLM and MFAS wrong, and five more stopped
  // periods end in OOF. That is ten LLM and ten MFAS pulses and nine FAS
  // pulses on s, and five of each on every other held position.
  task most_pulses(input int s, input int phys[$]);
    int     phy = s / PHY_POSITIONS;
    longint frame = errored_frame(env.far_end.source[s], 1);
    int     stopped;
    int     counted;
    longint first = -1;
    longint last = -1;
    watched = s;
    pulse_log.delete();

    // The counts are taken at the hold, because errored_frame() may choose the
    // lane frame after next, and the lane frame before it is then still counted
    wait_next_word(s, frame * FRAME_LANE_WORDS + 1);
    stopped = model.stopped_periods[phy];
    counted = model.counted_frames[s];
    hold(phys);
    wait_stops(phy, stopped + 4);
    resume(phys);
    wait_next_word(s, frame * FRAME_LANE_WORDS + 4);
    hold(phys);
    decided_cycle = model.last_decision[s];
    expect_model(model.counted_frames[s] == counted + 1 && decided_cycle == env.cycle,
                 $sformatf("position %0d: the errored lane frame decided before the second hold",
                           s));
    expect_model(!model.oof[s], $sformatf("position %0d in frame after its lane frame", s));
    wait_stops(phy, stopped + 9);
    expect_model(model.oof[s], $sformatf("position %0d out of frame after nine stopped periods",
                                         s));
    resume(phys);
    env.wait_cycles(model.late_cycles + 8);

    // Span of the model's pulses on s, stopped periods at their learned offset
    foreach (model.error_log[e]) begin
      longint lo;
      longint hi;
      longint nominal;
      if (model.error_log[e].lane != s || model.error_log[e].cycle < stop_cycle - 400) continue;
      model.pulse_window(model.error_log[e], lo, hi, nominal);
      if (first < 0 || nominal < first) first = nominal;
      if (nominal > last) last = nominal;
    end
    expect_model(first >= 0 && last - first <= SERVICE_CYCLES, $sformatf(
                 "position %0d: pulses from cycle %0d to %0d, within %0d cycles", s, first, last,
                 SERVICE_CYCLES));
    $display("cycle %0d: position %0d, errored lane frame at cycle %0d between stopped periods; model pulses over %0d cycles; pulses at cycles %s",
             env.cycle, s, decided_cycle, last - first, pulse_text());
  endtask

  // Every position has read `count` more lane frames, so no run of errors
  // carries into the next burst
  task wait_clean(input int count);
    int     base[OTL_LANES];
    bit     done = 0;
    longint limit = env.cycle + longint'(count + 2) * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    foreach (base[p]) base[p] = model.counted_frames[p];
    while (!done) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("fewer than %0d lane frames read on a position", count));
      done = 1;
      foreach (base[p]) if (model.counted_frames[p] < base[p] + count) done = 0;
    end
  endtask

  // A new PERIOD, written right after a design tick so that no tick of the
  // old value can be taken for the first one of the new value
  task set_period(input int unsigned period);
    longint limit = env.cycle + 2 * longint'(model.frame_period) + 16;
    wait_settled();
    while (!vif.period_tick) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no period_tick to write FRAME_CTRL after");
    end
    alarms.new_period = period;
    alarms.relearn = 1;
    env.ctrl.frame_period = period_t'(period);
    write_reg(OTL_REG_FRAME_CTRL, {22'h0, env.ctrl.frame_period});
    limit = env.cycle + 2048;
    while (alarms.relearn) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no period_tick in 2,048 cycles after a PERIOD write");
    end
    $display("cycle %0d: PERIOD %0d, first tick at cycle %0d", env.cycle, period,
             alarms.relearned_at);
  endtask

  // CHECKS
  // One strobe away from every pulse, and every counter of every position
  // equal to the pulses and to the model's latch
  task latch_exact(input string what);
    strobe();
    env.wait_cycles(model.late_cycles + 8);
    check_counters();
    if (model.latches.size() == 0 || !model.latches[$].exact ||
        model.latches[$].cycle != alarms.latch_cycles[$])
      env.fail($sformatf("the latch of cycle %0d is not compared with the model exactly (%s)",
                         alarms.latch_cycles[$], what));
  endtask

  // The burst of position s fell in the last latch
  function void expect_counts(input int s, input int count, input string what);
    for (int k = 0; k < LANE_ERROR_KINDS; k++)
    expect_model(model.latches[$].count[s][k] >= count, $sformatf(
                 "%s: %0d %s errors of position %0d in the latch, at least %0d expected", what,
                 model.latches[$].count[s][k], lane_error_name(k), s, count));
  endfunction

  function int position_on(input int phy);
    return PHY_POSITIONS * phy + $urandom_range(PHY_POSITIONS - 1);
  endfunction

  // CASE: RESUME AFTER ONE STOPPED PERIOD
  // One physical lane at a time, at the reset PERIOD, from far to close
  task resume_sweep();
    int after[$] = '{200, 120, 70, 40, 20, 10, 4, 1, 0};
    env.far_end.random_map();
    $display("map%s", env.far_end.map_text());
    wait_model_aligned(6);
    latch_exact("after alignment");
    foreach (after[i]) begin
      int s = position_on(i % PHY_LANES);
      stops_then_errored(s, '{s / PHY_POSITIONS}, 1, after[i]);
      latch_exact($sformatf("resume %0d cycles after the stopped period", after[i]));
      expect_counts(s, 2, "one stopped period and the errored lane frame");
      wait_clean(2);
    end
    wait_model_aligned(40);
    wait_words(2 * FRAME_WORDS, 8);
    latch_exact("after the last alignment");
  endtask

  // CASE: STOPPED PERIODS OF A SHORT PERIOD
  // Stopped periods 100 cycles apart on one physical lane, with an
  // errored lane frame after the third, before the first, and before five of
  // them, which take the lane out of frame
  task short_period();
    int s;
    env.far_end.random_map();
    $display("map%s", env.far_end.map_text());
    wait_model_aligned(6);
    set_high_skew(255);
    latch_exact("after alignment");

    set_period(SHORT_PERIOD);
    s = position_on($urandom_range(PHY_LANES - 1));
    stops_then_errored(s, '{s / PHY_POSITIONS}, 3, 5);
    latch_exact("three stopped periods and then the errored lane frame");
    expect_counts(s, 4, "three stopped periods and the errored lane frame");
    wait_clean(2);

    wait_model_aligned(10);
    s = position_on($urandom_range(PHY_LANES - 1));
    errored_then_stops(s, '{s / PHY_POSITIONS}, 3);
    latch_exact("the errored lane frame and then three stopped periods");
    expect_counts(s, 4, "the errored lane frame and three stopped periods");
    wait_clean(2);

    wait_model_aligned(10);
    s = position_on($urandom_range(PHY_LANES - 1));
    errored_then_stops(s, '{s / PHY_POSITIONS}, 5);
    expect_model(model.oof[s], "the position of the errored lane frame out of frame");
    latch_exact("the errored lane frame and then five stopped periods");
    expect_counts(s, 5, "the errored lane frame and four counted stopped periods");
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      int p = PHY_POSITIONS * (s / PHY_POSITIONS) + q;
      if (p != s) expect_counts(p, 5, "five stopped periods");
    end
    wait_model_aligned(12);
    wait_words(2 * FRAME_WORDS, 8);
    latch_exact("after the last alignment");
  endtask

  // CASE: EVERY POSITION AT ONCE
  // All four physical lanes held together, so every counter has a pulse of
  // every kind in each stopped period
  task all_lanes();
    int phys[$] = '{0, 1, 2, 3};
    int after[$] = '{120, 40, 10, 0};
    int s;
    env.far_end.random_map();
    $display("map%s", env.far_end.map_text());
    wait_model_aligned(6);
    set_high_skew(255);
    latch_exact("after alignment");
    foreach (after[i]) begin
      s = $urandom_range(OTL_LANES - 1);
      stops_then_errored(s, phys, 1, after[i]);
      latch_exact($sformatf("every lane resumed %0d cycles after the stopped period", after[i]));
      expect_counts(s, 2, "one stopped period and the errored lane frame");
      for (int p = 0; p < OTL_LANES; p++) expect_counts(p, 1, "one stopped period");
      wait_clean(2);
    end

    wait_model_aligned(10);
    set_period(SHORT_PERIOD);
    s = $urandom_range(OTL_LANES - 1);
    stops_then_errored(s, phys, 3, 2);
    latch_exact("three stopped periods of every lane and then the errored lane frame");
    expect_counts(s, 4, "three stopped periods and the errored lane frame");
    for (int p = 0; p < OTL_LANES; p++) expect_counts(p, 3, "three stopped periods");
    wait_clean(2);
    s = $urandom_range(OTL_LANES - 1);
    errored_then_stops(s, phys, 3);
    latch_exact("the errored lane frame and then three stopped periods of every lane");
    expect_counts(s, 4, "the errored lane frame and three stopped periods");
    wait_clean(2);

    wait_model_aligned(10);
    s = $urandom_range(OTL_LANES - 1);
    errored_then_stops(s, phys, 5);
    latch_exact("the errored lane frame and then five stopped periods of every lane");
    for (int p = 0; p < OTL_LANES; p++) expect_counts(p, 5, "five counted errors");
    wait_model_aligned(12);
    wait_words(2 * FRAME_WORDS, 8);
    latch_exact("after the last alignment");
  endtask

  // CASE: MOST PULSES PER COUNTER AT A PERIOD OF ONE CYCLE
  // The burst on each position of one physical lane in turn, then on one
  // position with every physical lane held
  task most_pulses_case();
    int phy = $urandom_range(PHY_LANES - 1);
    int s;
    env.far_end.random_map();
    $display("map%s", env.far_end.map_text());
    wait_model_aligned(6);
    set_high_skew(255);
    latch_exact("after alignment");
    set_period(SHORTEST_PERIOD);

    for (int q = 0; q < PHY_POSITIONS; q++) begin
      s = PHY_POSITIONS * phy + q;
      wait_model_aligned(12);
      latch_exact("aligned before the burst");
      most_pulses(s, '{phy});
      latch_exact($sformatf("most pulses on position %0d", s));
      expect_burst(s, '{phy});
    end

    wait_model_aligned(12);
    latch_exact("aligned before the burst on every lane");
    s = $urandom_range(OTL_LANES - 1);
    most_pulses(s, '{0, 1, 2, 3});
    latch_exact("most pulses with every physical lane held");
    expect_burst(s, '{0, 1, 2, 3});

    wait_model_aligned(12);
    wait_words(2 * FRAME_WORDS, 8);
    latch_exact("after the last alignment");
  endtask

  // Model's latch of the burst: ten, ten and nine on s, five on the other held positions
  function void expect_burst(input int s, input int phys[$]);
    foreach (phys[i])
    for (int q = 0; q < PHY_POSITIONS; q++) begin
      int p = PHY_POSITIONS * phys[i] + q;
      for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
        int count = p != s ? 5 : k == LANE_ERROR_FAS ? 9 : 10;
        expect_model(model.latches[$].count[p][k] == count, $sformatf(
                     "%0d %s errors of position %0d in the latch, %0d expected",
                     model.latches[$].count[p][k], lane_error_name(k), p, count));
      end
    end
  endfunction

  virtual task body();
    watch_pulses();
    case (name)
      "alarm_counter_burst_resume": resume_sweep();
      "alarm_counter_burst_period": short_period();
      "alarm_counter_burst_max": most_pulses_case();
      default: all_lanes();
    endcase
  endtask
endclass
