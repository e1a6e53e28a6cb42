// Line stopped for one to four frame periods, then resumed where it paused
class rx_stop_periods extends trail_test_base;
  localparam int STOPS = 3;
  localparam int RESUMED_FRAMES = 8;
  localparam longint PASS_MARGIN_CYCLES = 120;

  int                    periods;
  bit                    frame_end;
  bit                    strobe_in_stop;
  bdo_review_trail_model review_model;
  bit                    bdi_trail      [MAX_TRAILS];

  // RESULTS
  int                    mid_frame_passes;  // passes in a stop with rows still to come
  int                    stop_latches;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    review_model = new(cfg);
    review_model.guard_cycles = longint'(TRAIL_LATE_CYCLES);
    model = review_model;
    env.model = review_model;
    periods = name.substr(name.len() - 1, name.len() - 1).atoi();
    frame_end = $test$plusargs("frame_end");
    strobe_in_stop = $test$plusargs("strobe_in_stop");
    if (periods < 1 || periods > 4) $fatal(1, "%s: the name must end in 1 to 4", name);
  endfunction

  // Stops for the given number of idle periods plus a part period, so the
  // model and the design count exactly that many. The first stop, and every
  // stop with +frame_end, comes after the last trail slot of its frame. The
  // others come after the SM slot and before the row-3 group. A one-period
  // stop is kept short enough for the row-3 group to come before the
  // 1,024-cycle timer runs out.
  //
  // With +strobe_in_stop the strobe comes in the stop. The first two stops
  // send it early, and a stop of two periods or more in mid-frame then lasts
  // until the timer has run out and the pass has ended, so the pass latches
  // while row 3 is still to come. The third stop sends it late, where it
  // waits for a later run-out or for the next frame.
  task stop_line(input int stop);
    int     target = $urandom_range(190, 20);
    int     idle_before;
    longint extra = $urandom_range(400, 40);
    longint stop_cycles;
    longint start;
    longint strobe_cycle = -1;
    longint run_out;
    bit     late = stop == 0 || frame_end;
    if (late) target = $urandom_range(FRAME_WORDS - 1, FRAME_WORDS - 70);
    else if (periods == 1) extra = $urandom_range(250, 40);
    while (env.model.fword != target) env.wait_cycles(1);
    start = env.cycle;
    run_out = env.model.last_group_cycle + PASS_CYCLES;
    if (strobe_in_stop && !late && periods >= 2 &&
        start + longint'(periods) * IDLE_FRAME_CYCLES + extra < run_out + PASS_MARGIN_CYCLES)
      extra = run_out + PASS_MARGIN_CYCLES - start - longint'(periods) * IDLE_FRAME_CYCLES;
    expect_model(extra < IDLE_FRAME_CYCLES, "the stop ends inside its last idle period");
    stop_cycles = longint'(periods) * IDLE_FRAME_CYCLES + extra;
    if (strobe_in_stop)
      strobe_cycle = start + ((stop < 2) ? $urandom_range(100, 10) :
                              $urandom_range(stop_cycles - 20, stop_cycles / 2));
    idle_before = env.model.idle_frames;
    $display("STOP %0d: at frame word %0d, MFAS %0d, for %0d cycles%0s", stop, target,
             env.model.mfas_counter, stop_cycles,
             strobe_in_stop ? $sformatf(", strobe %0d cycles in", strobe_cycle - start) : "");
    env.gap.mode = GAP_STOPPED;
    while (env.cycle < start + stop_cycles) begin
      env.wait_cycles(1);
      if (env.cycle == strobe_cycle) begin
        vif.one_second = 1'b1;
        env.model.strobe();
      end
    end
    env.gap.mode = GAP_RANDOM;
    expect_model(env.model.idle_frames == idle_before + periods,
                 $sformatf("%0d idle periods counted, %0d wanted",
                           env.model.idle_frames - idle_before, periods));
    if (env.model.last_pass_cycle > start && !late) mid_frame_passes++;
  endtask

  // The far-end BDI of the chosen trails flips two frames ahead of the stop,
  // so its five-frame persistence runs across the idle periods
  task flip_bdi();
    for (int t = 0; t < trails(); t++)
      if (bdi_trail[t]) env.far_end.bdi[t] = !env.far_end.bdi[t];
    repeat (2) next_far_frame();
  endtask

  // The latch that the strobe in the stop started, in a pass or in the
  // first frame after the stop
  task compare_stop_latch(input int index, input int stop);
    trail_latch_t record;
    longint       limit = env.cycle + 3 * FRAME_CYCLES;
    while (model.latches.size() <= index) begin
      env.wait_cycles(1);
      model.sync_latches();
      if (env.cycle > limit) env.fail("stimulus check: the strobe in the stop never latched");
    end
    record = model.latches[index];
    stop_latches++;
    if (record.valid)
      compare_counts(record.near_end, record.far_end, $sformatf("latch of stop %0d", stop));
  endtask

  virtual task body();
    bit done;
    int compared;
    int latches;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      env.ctrl.trail[t].mode = ($urandom_range(1) == 0) ? MODE_MONITOR : MODE_TERMINATE;
      bdi_trail[t] = $urandom_range(1);
    end
    bdi_trail[TRAIL_SM] = 1;
    env.ctrl.persist.lof_frames = 12'd16;
    env.ctrl.persist.lom_frames = 12'd16;
    env.far_end.random_bei = 1;
    configure_all();
    start_checks();
    start_slot_rules();
    fork
      forever begin
        next_far_frame();
        random_bip_errors(60);
      end
    join_none
    wait_in_frame(6);
    env.wait_frames(3);
    strobe_and_compare("before the stops", done);

    for (int stop = 0; stop < STOPS; stop++) begin
      flip_bdi();
      latches = model.latches.size();
      stop_line(stop);
      env.wait_frames(RESUMED_FRAMES);
      expect_model(!env.model.oof && !env.model.oom, "frame and multiframe kept across the stop");
      check_align_status();
      check_defect_registers();
      if (strobe_in_stop) compare_stop_latch(latches, stop);
      strobe_and_compare($sformatf("after stop %0d", stop), done);
      compared += done;
    end
    expect_model(compared == STOPS, "latched counts were compared after every stop");
    $display("%0d latches from strobes in the stops, %0d passes in mid-frame, %0d rows served after a pass, %0d trails run by a pass and then with overhead",
             stop_latches, mid_frame_passes, review_model.rows_after_pass,
             review_model.trails_run_twice);
    if (strobe_in_stop && periods >= 2 && !frame_end) begin
      expect_model(mid_frame_passes >= 1, "the early strobe of a stop in mid-frame latched in a pass");
      expect_model(review_model.rows_after_pass >= 2 * mid_frame_passes,
                   "rows 3 and 4 were captured after each pass in mid-frame");
    end
    finish_slot_rules();
    finish_checks(STOPS);
  endtask
endclass
