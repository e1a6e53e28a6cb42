// Latching frame whose later rows arrive after the 1,024-cycle timer
class review_latch_timer extends review_realign_latch;
  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  // One word every 466 cycles keeps the receiver in frame, because no idle
  // frame is counted, while the frame makes almost no progress
  task crawl(input longint cycles);
    longint finish_cycle = env.cycle + cycles;
    longint idle_since = env.cycle;
    env.gap.mode = GAP_STOPPED;
    while (env.cycle < finish_cycle) begin
      if (env.cycle - idle_since >= longint'(IDLE_FRAME_CYCLES) - 2) begin
        env.gap.mode = GAP_FULL;
        env.wait_cycles(1);
        env.gap.mode = GAP_STOPPED;
        idle_since   = env.cycle;
      end
      env.wait_cycles(1);
    end
    env.gap.mode = GAP_RANDOM;
  endtask

  virtual task body();
    int     latches;
    int     after_tail;
    longint number;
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
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "reference");

    for (int round = 0; round < 3; round++) begin
      // The strobe latches the next frame, whose row-1 word 0 starts the crawl
      latches    = model.latches.size();
      after_tail = review_model.rows_after_tail;
      env.strobes_requested++;
      number = model.frame_number;
      limit  = env.cycle + 3 * FRAME_CYCLES;
      while (!(model.frame_number > number && model.frame_now.latch)) begin
        env.wait_cycles(1);
        if (env.cycle > limit) env.fail("stimulus check: no latching frame after the strobe");
      end
      crawl(PASS_CYCLES + 200 + 100 * round);
      compare_latch(latches, $sformatf("latching frame %0d held past the timer", round));
      env.wait_frames(2);
      expect_model(review_model.rows_after_tail == after_tail + 3,
                   "rows 2 to 4 of the latching frame arrived after its tail");
      expect_model(!env.model.oof, "the receiver stayed in frame");
    end

    // The late rows of the held frames are served and counted in the next interval
    env.wait_frames(2);
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "after the held frames");
    finish_slot_rules();
    finish_checks(0);
  endtask
endclass
