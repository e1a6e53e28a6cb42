// A pass without overhead that starts just before a frame's row-1 group
class review_pass_collision extends review_realign_latch;
  localparam int OFFSET_FIRST = -24;
  localparam int OFFSET_LAST = 24;
  localparam int OFFSET_STEP = 3;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  // Holds the line near the end of a frame, with one word every 466 cycles
  // so that no idle frame is counted, then runs it at full rate so that the
  // next frame start arrives offset cycles after a pass is due.
  task collide(input int offset);
    longint pass_cycle;
    longint restart;
    longint idle_since;
    int     words_left;
    while (!(env.model.fword >= 395 && env.model.fword <= 400)) env.wait_cycles(1);
    env.gap.mode = GAP_STOPPED;
    idle_since = env.cycle;
    pass_cycle = env.model.last_group_cycle + PASS_CYCLES;

    // The strobe is pending at the pass and the frame start, so whichever
    // comes first latches
    vif.one_second = 1'b1;
    env.model.strobe();
    forever begin
      words_left = FRAME_WORDS - 1 - env.model.fword;
      restart = pass_cycle - longint'(words_left) + longint'(offset);
      if (env.cycle >= restart - 1) break;
      if (env.cycle - idle_since >= longint'(IDLE_FRAME_CYCLES) - 2) begin
        env.gap.mode = GAP_FULL;
        env.wait_cycles(1);
        env.gap.mode = GAP_STOPPED;
        idle_since   = env.cycle;
      end
      env.wait_cycles(1);
    end
    if (env.verbose)
      $display(
          "cycle %0d: restart with %0d words left, offset %0d, pass due at %0d",
          env.cycle,
          words_left,
          offset,
          pass_cycle
      );
    env.gap.mode = GAP_FULL;
    env.wait_frames(2);
    env.gap.mode = GAP_RANDOM;
  endtask

  virtual task body();
    int latches;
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
    compare_latch(latches, "before the stops");

    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset += OFFSET_STEP) begin
      latches = model.latches.size();
      collide(offset);
      compare_latch(latches, $sformatf("pass %0d cycles before the frame", offset));
      env.wait_frames(1);
      expect_model(!env.model.oof && !env.model.oom, "the receiver stayed in frame");
    end
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "after the stops");
    finish_slot_rules();
    finish_checks(0);
  endtask
endclass
