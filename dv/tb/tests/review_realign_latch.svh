// One-second latch across a one-byte slip and the realignment that follows
class review_realign_latch extends trail_test_base;
  localparam longint LATCH_SETTLE_CYCLES = 300;

  int                    near_compared;
  int                    far_compared;

  bdo_review_trail_model review_model;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    review_model = new(cfg);
    review_model.guard_cycles = longint'(TRAIL_LATE_CYCLES);
    model = review_model;
    env.model = review_model;
  endfunction

  // Compares the model's latch number index once the design has written it.
  // Near-end counts need a usable BIP-8 in every frame of the period.
  task compare_latch(input int index, input string what);
    trail_latch_t record;
    while (model.latches.size() <= index) begin
      env.wait_cycles(1);
      model.sync_latches();
    end
    env.wait_cycles(LATCH_SETTLE_CYCLES);
    record = model.latches[index];
    for (int t = 0; t < trails(); t++) begin
      logic [APB_DATA_W-1:0] near_seen;
      logic [APB_DATA_W-1:0] far_seen;
      env.apb.read(REG_NEAR_END_COUNT + reg_addr_t'(8 * t), near_seen);
      env.apb.read(REG_FAR_END_COUNT + reg_addr_t'(8 * t), far_seen);
      if (longint'(far_seen) != record.far_end[t])
        env.fail($sformatf(
                 "%s: %s latched far-end %0d, expected %0d",
                 what,
                 trail_name(
                     t
                 ),
                 far_seen,
                 record.far_end[t]
                 ));
      far_compared++;
      if (record.valid) begin
        if (longint'(near_seen) != record.near_end[t])
          env.fail($sformatf(
                   "%s: %s latched near-end %0d, expected %0d",
                   what,
                   trail_name(
                       t
                   ),
                   near_seen,
                   record.near_end[t]
                   ));
        near_compared++;
      end
    end
    $display("%s: latch %0d of cycle %0d compared, near-end %0s", what, index, record.cycle,
             record.valid ? "compared" : "skipped for want of a usable BIP-8");
  endtask

  task wait_far_frame();
    int sent = env.far_end.frames_sent;
    while (env.far_end.frames_sent == sent) env.wait_cycles(1);
  endtask

  virtual task body();
    bit     at_oof = name == "review_realign_latch_oof";
    bit     stop = name == "review_realign_latch_stop";
    int     latches;
    int     candidates;
    int     pulses;
    string  what = "latch in the slipped frame";
    longint limit;
    for (int t = 0; t < MAX_TRAILS; t++)
      env.ctrl.trail[t].mode = ($urandom_range(1) == 0) ? MODE_MONITOR : MODE_TERMINATE;
    env.ctrl.persist.lof_frames = 12'd16;
    env.ctrl.persist.lom_frames = 12'd16;
    env.far_end.random_bei = 1;
    configure_all();
    start_checks();
    start_slot_rules();
    wait_in_frame(6);
    env.wait_frames(3);

    // Reference latch
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "before the slip");

    // The slip goes into the next frame built, one byte after its row-1
    // word 0, and the strobe into the middle of a frame so that the next
    // row-1 group latches. That group is the slipped frame, the frame of the
    // fifth FAS failure (none starts, so a pass or a later frame latches),
    // or the frame of the fourth failure with the line stopped after its
    // row-1 word 0, so that the fifth failure comes from the idle time.
    candidates = env.model.candidates;
    pulses = latched_pulses;
    wait_far_frame();
    env.far_end.slip_bytes = 1;
    env.far_end.slip_at = WORD_BYTES;
    latches = model.latches.size();
    if (at_oof) begin
      repeat (5) wait_far_frame();
      what = "first latch after the fifth FAS failure";
    end
    if (stop) begin
      repeat (4) wait_far_frame();
      what = "latch in the frame abandoned by the stopped line";
    end
    env.strobes_requested++;
    if (stop) begin
      longint number = model.frame_number;
      limit = env.cycle + 3 * FRAME_CYCLES;
      while (!(model.frame_number > number && model.frame_now.latch)) begin
        env.wait_cycles(1);
        if (env.cycle > limit) env.fail("stimulus check: no latching frame after the strobe");
      end
      env.gap.mode = GAP_STOPPED;
      limit = env.cycle + 2 * FRAME_CYCLES;
      while (!env.model.oof) begin
        env.wait_cycles(1);
        if (env.cycle > limit) env.fail("stimulus check: the stopped line did not enter OOF");
      end
      env.wait_frames(3);
      env.gap.mode = GAP_RANDOM;
    end
    compare_latch(latches, what);

    // Realignment one byte later
    limit = env.cycle + 10 * FRAME_CYCLES;
    while (env.model.candidates == candidates) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("stimulus check: the slip forced no new alignment");
    end
    wait_in_frame(12);
    env.wait_frames(3);
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "after the realignment");
    expect_model(latched_pulses == pulses + 2, $sformatf(
                 "counters_latched pulsed %0d times for two latches", latched_pulses - pulses));
    $display("counters compared %0d far-end %0d near-end, %0d rows in OOF not served",
             far_compared, near_compared, review_model.rows_in_oof);
    finish_slot_rules();
    finish_checks(0);
  endtask
endclass
