// A pass without a frame that falls just before a row-3 capture
class review_pass_row3 extends review_realign_latch;
  localparam int OFFSET_FIRST = -8;
  localparam int OFFSET_LAST = 72;
  localparam int OFFSET_STEP = 4;
  localparam int ROW3_WORD = ROW_PM * ROW_WORDS;
  localparam int HOLD_WORD = ROW3_WORD - 12;

  // PM and TCM1 to TCM3 get no errors, so their counts and BEI stay zero
  // whichever side of a latching pass their slots fall. The other trails get
  // BIP errors and random BEI. The _counts variant gives the row-3 trails
  // errors too, so that the latched counts show on which side of the pass
  // each row-3 slot fell and that no row-3 trail lost the held frame.
  bit          row3_trail        [MAX_TRAILS];
  bit          row3_errors;
  tti_t        far_tti           [MAX_TRAILS];

  // MONITOR
  int          last_fword;
  longint      row3_cycle;
  longint      pass_first;
  longint      pass_last;
  longint      group_start;
  int          tx_frame_word = -1;
  bit          tracing;
  bit          pass_ran        [MAX_TRAILS];
  longint      bei_checked;

  // RESULTS
  int          overlaps;
  int          served_after_pass;  // row-3 trails seen in the pass, then with overhead
  int          offsets_seen      [int];
  int          bank_checks;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    row3_errors = name == "review_pass_row3_counts";
    watchdog_cycles = 1_000_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  // Row-3 word 0 in the model, pass and group slots in the design, and the
  // BEI that the row-3 levels send
  task monitor();
    forever begin
      @(negedge vif.clk);
      #0.3ns;
      if (env.model.fword == ROW3_WORD && last_fword != ROW3_WORD) row3_cycle = env.cycle;
      last_fword = env.model.fword;
      if (vif.slot.start && trail_of_slot(vif.slot.id) >= 0) begin
        if (env.verbose && tracing)
          $display("cycle %0d: %s slot, overhead %0d, latch %0d", env.cycle,
                   trail_name(trail_of_slot(vif.slot.id)), vif.slot.overhead, vif.slot.latch);
        if (!vif.slot.overhead) begin
          if (pass_first < 0) pass_first = env.cycle;
          pass_last = env.cycle;
          if (tracing) pass_ran[trail_of_slot(vif.slot.id)] = 1;
        end else if (row3_trail[trail_of_slot(vif.slot.id)]) begin
          if (group_start < 0) group_start = env.cycle;
          if (tracing && pass_ran[trail_of_slot(vif.slot.id)]) served_after_pass++;
        end
      end
      check_tx_bei();
    end
  endtask

  function void check_tx_bei();
    if (!vif.line_tx.valid) return;
    if (vif.line_tx.sof) tx_frame_word = 0;
    else if (tx_frame_word >= 0) tx_frame_word++;
    if (row3_errors || tx_frame_word != ROW3_WORD ||
        env.cycle - last_mode_change[TRAIL_PM] < TX_SETTLE_CYCLES)
      return;
    for (int t = 0; t < trails(); t++) begin
      int unsigned lane = trail_col(t) + 1;
      logic [7:0]  third;
      if (!row3_trail[t]) continue;
      third = lane_of(vif.line_tx.data, lane) ^ bdo_keystream::at(ROW3_WORD * WORD_BYTES + lane);
      bei_checked++;
      if (third[7:4] != 4'd0)
        env.fail($sformatf("%s sends BEI %0d, but every received frame was free of errors",
                           trail_name(t), third[7:4]));
    end
  endfunction

  task drive_errors();
    forever begin
      next_far_frame();
      for (int t = 0; t < MAX_TRAILS; t++) begin
        bit quiet = row3_trail[t] && !row3_errors;
        env.far_end.bei[t] = quiet ? 4'd0 : 4'($urandom);
        env.far_end.bip_error[t] = (quiet || $urandom_range(1) == 0) ? 8'h00 : 8'($urandom);
      end
    end
  endtask

  // Holds the frame after its row-1 group and releases it at full rate, so
  // that row 3's word 0 arrives offset cycles after the pass is due and
  // row 4 follows 102 cycles later. One word every 466 cycles keeps the
  // receiver from counting an idle frame.
  task hold(input int offset, input bit strobe, output mfas_t mfas);
    longint number = model.frame_number;
    longint pass_cycle;
    longint target;
    longint restart;
    longint idle_since;
    int     words_left;
    longint limit = env.cycle + 3 * FRAME_CYCLES;
    while (model.frame_number == number) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("stimulus check: no frame start");
    end
    expect_model(!model.frame_now.latch, "the held frame does not latch");
    mfas = model.frame_now.mfas;
    pass_cycle = env.model.last_group_cycle + PASS_CYCLES;
    target = pass_cycle + longint'(offset);
    env.gap.mode = GAP_FULL;
    while (env.model.fword < HOLD_WORD) env.wait_cycles(1);
    env.gap.mode = GAP_STOPPED;
    idle_since = env.cycle;
    if (strobe) env.strobes_requested++;
    tracing = 1;
    foreach (pass_ran[t]) pass_ran[t] = 0;
    row3_cycle = -1;
    pass_first = -1;
    pass_last = -1;
    group_start = -1;
    forever begin
      words_left = ROW3_WORD - env.model.fword;
      restart = target - longint'(words_left);
      if (env.cycle >= restart - 1) break;
      if (env.cycle - idle_since >= longint'(IDLE_FRAME_CYCLES) - 2) begin
        env.gap.mode = GAP_FULL;
        env.wait_cycles(1);
        env.gap.mode = GAP_STOPPED;
        idle_since   = env.cycle;
      end
      env.wait_cycles(1);
    end
    env.gap.mode = GAP_FULL;
    while (row3_cycle < 0) env.wait_cycles(1);
    expect_model(env.strobes_requested == 0, "the strobe went out before the pass");
    offsets_seen[int'(row3_cycle - pass_cycle)]++;
    env.wait_cycles(FRAME_WORDS - ROW3_WORD + 40);
    tracing = 0;
    if (pass_first >= 0 && group_start >= pass_first && group_start <= pass_last + PASS_SLOT_CYCLES)
      overlaps++;
    if (env.verbose)
      $display("cycle %0d: row 3 at pass %0d, pass slots %0d to %0d, row-3 group at %0d",
               env.cycle, row3_cycle - pass_cycle, pass_first - pass_cycle,
               pass_last - pass_cycle, group_start - pass_cycle);
  endtask

  // The TTI byte of the held frame in both received banks, against the
  // model's banks. Which bank is accepted is not visible, so either order
  // is taken, and the byte must sit in the received one.
  task check_banks(input mfas_t mfas, input string what);
    int index = int'(mfas) % TTI_BYTES;
    for (int t = 0; t < trails(); t++) begin
      logic [31:0] bank_a;
      logic [31:0] bank_b;
      logic [7:0]  seen_a;
      logic [7:0]  seen_b;
      logic [7:0]  accepted = model.accepted_bank[t][index];
      logic [7:0]  received = model.received_bank[t][index];
      if (!row3_trail[t]) continue;
      env.apb.read(REG_RAM_WINDOW + reg_addr_t'(256 * t + RAM_TTI_BANK_A + (index & ~3)), bank_a);
      env.apb.read(REG_RAM_WINDOW + reg_addr_t'(256 * t + RAM_TTI_BANK_B + (index & ~3)), bank_b);
      seen_a = bank_a[8*(index%4)+:8];
      seen_b = bank_b[8*(index%4)+:8];
      bank_checks++;
      if (!((seen_a == accepted && seen_b == received) || (seen_a == received && seen_b == accepted)))
        env.fail($sformatf("%s: %s TTI byte %0d reads %02h and %02h in the banks, expected %02h received and %02h accepted",
                           what, trail_name(t), index, seen_a, seen_b, received, accepted));
    end
  endtask

  virtual task body();
    int    latches;
    mfas_t mfas;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      row3_trail[t] = trail_row(t) == ROW_PM;
      env.ctrl.trail[t].mode = MODE_TERMINATE;
      far_tti[t] = random_tti();
      for (int i = 0; i < TTI_BYTES; i++) if (far_tti[t][i] == 8'h00) far_tti[t][i] = 8'h5A;
      set_far_tti(t, far_tti[t]);
    end
    env.ctrl.persist.stat_persist = 4'd1;
    env.ctrl.persist.lof_frames = 12'd16;
    env.ctrl.persist.lom_frames = 12'd16;
    configure_all();
    start_checks();
    start_slot_rules();
    fork
      monitor();
      drive_errors();
    join_none
    wait_in_frame(6);
    env.wait_frames(3);
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "before the holds");

    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset += OFFSET_STEP) begin
      for (int strobe = 0; strobe < 2; strobe++) begin
        string what = $sformatf("row 3 %0d cycles after the pass is due, %s", offset,
                                strobe ? "latching" : "without a strobe");
        latches = model.latches.size();
        hold(offset, strobe, mfas);
        check_banks(mfas, what);
        if (strobe) compare_latch(latches, what);
        env.gap.mode = GAP_RANDOM;
        env.wait_frames(2);
        expect_model(!env.model.oof && !env.model.oom, "the receiver stayed in frame");
      end
    end
    latches = model.latches.size();
    env.strobes_requested++;
    compare_latch(latches, "after the holds");
    $display("A2: row-3 capture against the pass (cycles: times)");
    foreach (offsets_seen[o]) $display("  %0d: %0d", o, offsets_seen[o]);
    $display("A2: %0d holds with the row-3 group inside the pass, %0d row-3 trails run by the pass before their row (model), %0d seen served with overhead after it, %0d bank checks, %0d BEI checked",
             overlaps, review_model.trails_run_twice, served_after_pass, bank_checks, bei_checked);
    expect_model(overlaps > 0, "a row-3 group met the pass slots");
    expect_model(review_model.trails_run_twice > 0, "a pass started a row-3 trail before its row");
    if (served_after_pass != review_model.trails_run_twice)
      env.fail($sformatf("%0d row-3 trail slots with overhead followed their pass slot, the model has %0d",
                         served_after_pass, review_model.trails_run_twice));
    finish_slot_rules();
    if (!row3_errors)
      expect_model(bei_checked > 0, "transmitted BEI of the row-3 levels was checked");
    finish_checks(0);
  endtask
endclass
