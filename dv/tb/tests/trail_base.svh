// Common checks and stimulus helpers of the trail tests.

localparam reg_addr_t REG_DEFECT_STATUS = 16'h0400;  // + 4t
localparam int unsigned TRAIL_LATE_CYCLES = 160;
localparam int unsigned TRAIL_SETTLE_CYCLES = 200;
localparam longint TX_SETTLE_CYCLES = 700;
localparam longint FRAME_LATCH_END_CYCLES = 1122;  // from the latching frame's row-1 capture
localparam longint PASS_LATCH_END_CYCLES = 105;  // from the pass start

typedef logic [7:0] tti_t[TTI_BYTES];

class trail_test_base extends bdo_test_base;

  bdo_trail_model model;

  // DEFECT EDGE CHECK
  trail_edge_t    pending[MAX_TRAILS][DEFECT_BITS][$];
  trail_defects_t dut_raw[MAX_TRAILS];
  longint         delay_min[MAX_TRAILS];
  longint         delay_max[MAX_TRAILS];
  int             raw_edges_checked;
  longint         correlated_checks;
  int             register_checks;
  longint         last_align_change;
  bit             model_lof;
  bit             model_lom;
  bit             checks_running;

  // TRANSMIT BDI CHECK
  int             tx_word = -1;
  bit             tsf_now[MAX_TRAILS];
  longint         last_tsf_change[MAX_TRAILS];
  longint         last_mode_change[MAX_TRAILS];
  longint         tx_bdi_checks;
  bit             check_tx_bdi = 1;

  // SLOT TIMES
  longint         last_trail_slot;

  // SLOT RULES
  bit             slot_rules;
  bit             served[MAX_TRAILS];  // with overhead in this frame
  bit             latch_open;
  bit             latched[MAX_TRAILS];
  bit             latched_plain[MAX_TRAILS];  // first latch without overhead
  bit             latch_by_pass;
  bit             pass_interrupted;  // a group slot ran inside the pass
  longint         latch_start;
  longint         latch_end_limit;
  int             pass_slots;
  longint         pm_latch_start = -1;
  int unsigned    pm_latch_cycles;
  longint         busy_until = -1;  // last cycle of the latest slot
  longint         sm_delay = -1;  // least SM start after the model's row-1 word 0
  int             model_passes_before;
  int             latches_opened;
  int             latches_closed;
  int             latched_pulses;
  int             second_latches;
  int             passes_seen;
  int             passes_timed;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    model = new(cfg);
    env.model = model;
    model.guard_cycles = TRAIL_LATE_CYCLES;
    watchdog_cycles = 600000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    for (int t = 0; t < MAX_TRAILS; t++) begin
      delay_min[t] = 1 << 30;
      delay_max[t] = -1;
      last_tsf_change[t] = 0;
      last_mode_change[t] = 0;
    end
  endfunction

  function int trails();
    return num_trails(env.cfg);
  endfunction

  // CONFIGURATION
  // Copies the control bundle into the model and writes every register
  task configure_all();
    copy_ctrl();
    env.apply_ctrl();
    for (int t = 0; t < MAX_TRAILS; t++) last_mode_change[t] = env.cycle;
  endtask

  function void copy_ctrl();
    model.tti_persist = env.ctrl.persist.tti_persist;
    model.stat_persist = env.ctrl.persist.stat_persist;
    model.lof_frames = env.ctrl.persist.lof_frames;
    model.lom_frames = env.ctrl.persist.lom_frames;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      model.tim_mask[t] = env.tim_mask[t];
      model.tim_action[t] = env.ctrl.trail[t].tim_action;
    end
  endfunction

  // Waits for the middle of a row, clear of every trail slot, so that a
  // configuration write has a known first slot.
  task wait_quiet_point();
    while (!(env.model.fword % ROW_WORDS >= 72 && env.model.fword % ROW_WORDS <= 80))
      env.wait_cycles(1);
  endtask

  // Writes the trail registers from env.ctrl at a quiet point
  task write_trails(input bit trail_set[MAX_TRAILS]);
    longint start;
    wait_quiet_point();
    start = env.cycle;
    for (int t = 0; t < trails(); t++) begin
      bit fail_before = model.signal_fail_condition();
      bit ais_before = model.ais_condition();
      if (!trail_set[t]) continue;
      env.apb.write(REG_TRAIL_CTRL + reg_addr_t'(4 * t), env.trail_ctrl_word(t));
      if (env.tim_mask[t] != env.tim_mask_written[t]) env.write_tim_mask(t);
      if (model.trail_mode[t] != env.ctrl.trail[t].mode) last_mode_change[t] = env.cycle;
      model.trail_mode[t] = env.ctrl.trail[t].mode;
      model.tim_mask[t] = env.tim_mask[t];
      model.tim_action[t] = env.ctrl.trail[t].tim_action;
      if (model.signal_fail_condition() != fail_before || model.ais_condition() != ais_before)
        skip_consequent_change();
    end
    if (last_trail_slot >= start)
      env.fail("a trail slot ran during a configuration write, so its first slot is unknown");
  endtask

  // The block takes a new mode at the write, a cycle or two before the model
  // does, so client signal fail is not compared on the words in flight or
  // within the guard that follows.
  function void skip_consequent_change();
    model.last_ais_change = env.cycle + model.guard_cycles;
    model.ais_previous = model.ais_condition();
    foreach (env.pending_words[i]) env.pending_words[i].check_signal_fail = 0;
    foreach (model.client_words[i]) model.client_words[i].check_signal_fail = 0;
  endfunction

  task write_trail(input int t);
    bit trail_set[MAX_TRAILS];
    foreach (trail_set[i]) trail_set[i] = i == t;
    write_trails(trail_set);
  endtask

  // Expected TTI through the RAM window, each word written while the trail
  // slots are at least a frame away from its four indices
  task write_expected(input int t, input tti_t value);
    for (int k = 0; k < TTI_BYTES / 4; k++) begin
      logic [31:0] data;
      int          distance;
      for (int i = 0; i < 4; i++) data[8*i+:8] = value[4*k+i];
      distance = (int'(env.model.mfas_counter) % TTI_BYTES - 4 * k + TTI_BYTES) % TTI_BYTES;
      while (distance < 5 || distance > 62) begin
        env.wait_cycles(1);
        distance = (int'(env.model.mfas_counter) % TTI_BYTES - 4 * k + TTI_BYTES) % TTI_BYTES;
      end
      env.apb.write(REG_RAM_WINDOW + reg_addr_t'(256 * t + 4 * k), data);
      for (int i = 0; i < 4; i++) model.expected_tti[t][4*k+i] = value[4*k+i];
    end
  endtask

  function void set_far_tti(input int t, input tti_t value);
    for (int i = 0; i < TTI_BYTES; i++) env.far_end.tti[t][i] = value[i];
  endfunction

  function tti_t random_tti();
    tti_t value;
    for (int i = 0; i < TTI_BYTES; i++) value[i] = 8'($urandom);
    return value;
  endfunction

  function tti_t zero_tti();
    tti_t value;
    for (int i = 0; i < TTI_BYTES; i++) value[i] = 8'h00;
    return value;
  endfunction

  // Returns once the far end has built a frame, so that settings made now
  // apply to the next frame it builds
  task next_far_frame();
    int sent = env.far_end.frames_sent;
    while (env.far_end.frames_sent == sent) env.wait_cycles(1);
  endtask

  // Returns when the next frame built will carry MFAS index (mod 64)
  task far_frame_at_index(input int index);
    next_far_frame();
    while (int'(env.far_end.mfas) % TTI_BYTES != index) next_far_frame();
  endtask

  // SLOT RULES
  // Every trail slot against the slot order and latch rules: one slot with
  // overhead per trail and frame, no row-1 group while a latch is open, a
  // latch opened by SM only, every slot latching while a latch is open and
  // none otherwise, a slot without overhead always latching, PM latching
  // last, and a trail latching twice only with overhead after its pass or
  // tail slot. A pass starts when the model's timer runs out, like a group
  // at its capture, or after the running slot. Its slots run back to back
  // unless a group comes between, and counters_latched follows PM's slot.
  task start_slot_rules();
    slot_rules = 1;
    model_passes_before = env.model.pass_cycles.size();
    foreach (served[t]) served[t] = 1'b0;
  endtask

  function void check_slot_rules(input longint now);
    slot_t  slot = vif.slot;
    int     t;
    int unsigned cycles;
    if (vif.counters_latched) begin
      latched_pulses++;
      if (pm_latch_start < 0 || now <= pm_latch_start ||
          now > pm_latch_start + longint'(pm_latch_cycles))
        env.fail($sformatf("counters_latched at cycle %0d, PM's latching slot started at %0d",
                           now, pm_latch_start));
      if (now > latch_end_limit)
        env.fail($sformatf("latch opened at cycle %0d ended at %0d, after its bound at %0d",
                           latch_start, now, latch_end_limit));
      pm_latch_start = -1;
    end
    if (!slot.start) return;
    t = trail_of_slot(slot.id);
    cycles = (t < 0) ? SLOT_CYCLES : (slot.overhead ? TRAIL_SLOT_CYCLES : PASS_SLOT_CYCLES);
    if (t < 0) begin
      busy_until = now + longint'(cycles) - 1;
      if (latch_by_pass) pass_interrupted = 1;
      return;
    end

    // Frames
    if (t == TRAIL_SM && slot.overhead) begin
      if (latch_open) env.fail("a row-1 group started while a latch was open");
      foreach (served[i]) served[i] = 1'b0;
      if (now - model.frame_now.cycle < sm_delay || sm_delay < 0)
        sm_delay = now - model.frame_now.cycle;
    end
    if (slot.overhead) begin
      if (served[t])
        env.fail($sformatf("%s served twice with overhead in one frame", trail_name(t)));
      served[t] = 1'b1;
      if (latch_by_pass) pass_interrupted = 1;
    end else if (!slot.latch) begin
      env.fail($sformatf("%s slot without overhead does not latch", trail_name(t)));
    end

    // Latches
    if (slot.latch && !latch_open) begin
      if (t != TRAIL_SM)
        env.fail($sformatf("%s latches with no latch open, which only SM opens", trail_name(t)));
      open_latch(now, slot.overhead);
    end else if (!slot.latch && latch_open) begin
      env.fail($sformatf("%s slot does not latch while a latch is open", trail_name(t)));
    end
    if (slot.latch) begin
      if (latched[t] && !(latched_plain[t] && slot.overhead && t != TRAIL_PM))
        env.fail($sformatf("%s latched twice in one latch (overhead %0d)", trail_name(t),
                           slot.overhead));
      if (latched[t]) second_latches++;
      latched[t] = 1'b1;
      latched_plain[t] = !slot.overhead;
      if (latch_by_pass && !slot.overhead && !pass_interrupted) begin
        if (now != latch_start + longint'(pass_slots) * PASS_SLOT_CYCLES)
          env.fail($sformatf("pass slot of %s at cycle %0d, the pass started at %0d", trail_name(t),
                             now, latch_start));
        pass_slots++;
      end
      if (t == TRAIL_PM) begin
        for (int i = 0; i < trails(); i++)
          if (!latched[i])
            env.fail($sformatf("PM closed a latch before %s latched", trail_name(i)));
        latch_open = 0;
        latch_by_pass = 0;
        latches_closed++;
        pm_latch_start = now;
        pm_latch_cycles = cycles;
      end
    end
    busy_until = now + longint'(cycles) - 1;
  endfunction

  // A latch opened by a slot without overhead is a pass. It must match a
  // pass of the model, and start where the model's timer ran out, or after
  // the slot running then, within one cycle. A latch ends within its bound
  // from the pass start, or from the latching frame's row-1 capture, which
  // is taken as the cycle before the SM slot of an unobstructed group.
  function void open_latch(input longint now, input bit overhead);
    latch_open = 1;
    latch_start = now;
    latch_end_limit = overhead ?
        model.frame_now.cycle + sm_delay - 1 + FRAME_LATCH_END_CYCLES :
        now + PASS_LATCH_END_CYCLES;
    latches_opened++;
    foreach (latched[i]) begin
      latched[i] = 1'b0;
      latched_plain[i] = 1'b0;
    end
    latch_by_pass = !overhead;
    pass_interrupted = 0;
    pass_slots = 0;
    if (!overhead) begin
      longint run_out = -1;
      longint due;
      passes_seen++;
      foreach (env.model.pass_cycles[i])
        if (env.model.pass_cycles[i] <= now) run_out = env.model.pass_cycles[i];
      if (run_out < 0 || now - run_out > 2 * SERVICE_BOUND_CYCLES)
        env.fail($sformatf("a pass started at cycle %0d with no pending strobe in the model", now));
      if (sm_delay < 0) return;
      due = run_out + sm_delay;
      if (busy_until >= due) due = busy_until + 1;
      if (now < due - 1 || now > due + 1)
        env.fail($sformatf("pass started at cycle %0d, the timer ran out at %0d and it was due at %0d",
                           now, run_out, due));
      passes_timed++;
    end
  endfunction

  task finish_slot_rules();
    int model_passes = env.model.pass_cycles.size() - model_passes_before;
    $display("slot rules: %0d latches opened, %0d closed, %0d counters_latched, %0d second latches, %0d passes (%0d timed, model %0d), SM %0d cycles after row 1",
             latches_opened, latches_closed, latched_pulses, second_latches, passes_seen,
             passes_timed, model_passes, sm_delay);
    if (latched_pulses != latches_closed)
      env.fail($sformatf("%0d counters_latched pulses for %0d closed latches", latched_pulses,
                         latches_closed));
    if (passes_seen != model_passes)
      env.fail($sformatf("the design ran %0d passes, the model %0d", passes_seen, model_passes));
    expect_model(env.model.latch_timing_unknown == 0,
                 "no run-out fell where a latching frame's PM slot might still be running");
  endtask

  // CHECKS
  task start_checks();
    resync_checks();
    fork
      forever begin
        env.wait_cycles(1);
        if (checks_running) check_cycle();
      end
    join_none
  endtask

  // Defect edges are compared from the design's present state on, for
  // example again after a reset
  function void resync_checks();
    for (int t = 0; t < MAX_TRAILS; t++) begin
      dut_raw[t] = vif.status.raw[t];
      for (int b = 0; b < DEFECT_BITS; b++) pending[t][b].delete();
      if (t < trails() && dut_raw[t] != '0)
        env.fail($sformatf("%s raw defects %08b after reset", trail_name(t), dut_raw[t]));
    end
    model_lof = env.model.lof;
    model_lom = env.model.lom;
    checks_running = 1;
  endfunction

  function void check_cycle();
    longint now = env.cycle;

    if (vif.slot.start && trail_of_slot(vif.slot.id) >= 0) last_trail_slot = now;
    if (slot_rules) check_slot_rules(now);

    if (env.model.lof != model_lof || env.model.lom != model_lom) begin
      last_align_change = now;
      model_lof = env.model.lof;
      model_lom = env.model.lom;
    end

    while (model.raw_edges.size() > 0) begin
      trail_edge_t item = model.raw_edges.pop_front();
      if (env.verbose)
        $display("cycle %0d: model %s %s -> %0d", item.cycle, trail_name(item.trail),
                 defect_name(item.defect), item.value);
      pending[item.trail][item.defect].push_back(item);
    end

    for (int t = 0; t < trails(); t++) begin
      trail_defects_t seen = vif.status.raw[t];
      trail_defects_t expected_correlated;
      bit             tsf;
      for (int b = 0; b < DEFECT_BITS; b++) begin
        if (seen[b] !== dut_raw[t][b]) check_edge(t, b, seen[b], now);
        if (pending[t][b].size() > 0 && now > pending[t][b][0].cycle + TRAIL_LATE_CYCLES)
          env.fail($sformatf("%s %s edge to %0d of the frame at cycle %0d did not occur",
                             trail_name(t), defect_name(b), pending[t][b][0].value,
                             pending[t][b][0].cycle));
      end
      dut_raw[t] = seen;

      // Correlated defects once the model has been steady long enough
      if (now - model.last_raw_change > TRAIL_SETTLE_CYCLES &&
          now - last_align_change > TRAIL_SETTLE_CYCLES) begin
        expected_correlated = model.correlated(t);
        correlated_checks++;
        if (vif.status.correlated[t] !== expected_correlated)
          env.fail($sformatf("%s correlated defects %08b, expected %08b (raw %08b in the model, %08b in the design, mode %0d)",
                             trail_name(t), vif.status.correlated[t], expected_correlated,
                             model.raw[t], seen, model.trail_mode[t]));
      end

      tsf = model.trail_signal_fail(t);
      if (tsf != tsf_now[t]) begin
        tsf_now[t] = tsf;
        last_tsf_change[t] = now;
      end
    end

    check_tx_word(now);
  endfunction

  function void check_edge(input int t, input int b, input logic value, input longint now);
    trail_edge_t expected;
    longint      delay;
    if (env.verbose)
      $display("cycle %0d: DUT %s %s -> %0d", now, trail_name(t), defect_name(b), value);
    if (pending[t][b].size() == 0)
      env.fail($sformatf("%s %s went to %0d with no edge in the model (model raw %08b)",
                         trail_name(t), defect_name(b), value, model.raw[t]));
    expected = pending[t][b].pop_front();
    delay = now - expected.cycle;
    if (expected.value != value)
      env.fail($sformatf("%s %s went to %0d, model expects %0d", trail_name(t), defect_name(b),
                         value, expected.value));
    if (delay < 0 || delay > TRAIL_LATE_CYCLES)
      env.fail($sformatf("%s %s edge to %0d at cycle %0d, model frame row start at cycle %0d",
                         trail_name(t), defect_name(b), value, now, expected.cycle));
    if (delay < delay_min[t]) delay_min[t] = delay;
    if (delay > delay_max[t]) delay_max[t] = delay;
    raw_edges_checked++;
  endfunction

  // BDI of every terminated level on the line, against the model's trail
  // signal fail when both have been steady for longer than the transmit delay
  function void check_tx_word(input longint now);
    if (!vif.line_tx.valid) return;
    if (vif.line_tx.sof) tx_word = 0;
    else if (tx_word >= 0) tx_word++;
    if (!check_tx_bdi || tx_word < 0 || tx_word >= FRAME_WORDS || tx_word % ROW_WORDS != 0) return;
    for (int t = 0; t < trails(); t++) begin
      int unsigned lane = trail_col(t) + 1;
      logic [7:0]  third;
      if (trail_row(t) != tx_word / ROW_WORDS) continue;
      if (model.trail_mode[t] != MODE_TERMINATE || now - last_mode_change[t] < TX_SETTLE_CYCLES ||
          now - last_tsf_change[t] < TX_SETTLE_CYCLES)
        continue;
      third = lane_of(vif.line_tx.data, lane) ^ bdo_keystream::at(tx_word * WORD_BYTES + lane);
      tx_bdi_checks++;
      if (third[3] != tsf_now[t])
        env.fail($sformatf("%s transmitted BDI %0d, trail signal fail is %0d", trail_name(t),
                           third[3], tsf_now[t]));
    end
  endfunction

  // DEFECT_STATUS of every trail, kept only when the model is steady
  task check_defect_registers();
    for (int t = 0; t < trails(); t++) begin
      logic [31:0] value;
      longint      start = env.cycle;
      env.apb.read(REG_DEFECT_STATUS + reg_addr_t'(4 * t), value);
      if (start - model.last_raw_change <= TRAIL_SETTLE_CYCLES ||
          start - last_align_change <= TRAIL_SETTLE_CYCLES || model.last_raw_change >= start)
        continue;
      register_checks++;
      if (value[7:0] != model.raw[t] || value[15:8] != model.correlated(t) || value[31:16] != 0)
        env.fail($sformatf("%s DEFECT_STATUS %08h, expected raw %08b correlated %08b",
                           trail_name(t), value, model.raw[t], model.correlated(t)));
    end
  endtask

  // Latched counters of every trail through APB
  task compare_counts(input longint near_end[MAX_TRAILS], input longint far_end[MAX_TRAILS],
                      input string what);
    for (int t = 0; t < trails(); t++) begin
      logic [APB_DATA_W-1:0] near_seen;
      logic [APB_DATA_W-1:0] far_seen;
      env.apb.read(REG_NEAR_END_COUNT + reg_addr_t'(8 * t), near_seen);
      env.apb.read(REG_FAR_END_COUNT + reg_addr_t'(8 * t), far_seen);
      if (longint'(near_seen) != near_end[t] || longint'(far_seen) != far_end[t])
        env.fail($sformatf("%s: %s latched near-end %0d far-end %0d, expected %0d %0d", what,
                           trail_name(t), near_seen, far_seen, near_end[t], far_end[t]));
    end
  endtask

  // One strobe in the middle of a frame, then the model's latch is compared
  // once the design has had a frame to write it. Returns 0 when the latch
  // covered frames without a usable BIP-8.
  task strobe_and_compare(input string what, output bit compared);
    int latches = model.latches.size();
    trail_latch_t record;
    env.strobes_requested++;
    while (model.latches.size() == latches) begin
      env.wait_cycles(1);
      model.sync_latches();
    end
    env.wait_frames(1);
    record = model.latches[latches];
    compared = record.valid;
    if (record.valid) compare_counts(record.near_end, record.far_end, what);
  endtask

  task finish_checks(input int min_edges);
    env.wait_cycles(TRAIL_LATE_CYCLES + 10);
    for (int t = 0; t < trails(); t++)
      for (int b = 0; b < DEFECT_BITS; b++)
        if (pending[t][b].size() > 0)
          env.fail($sformatf("%s %s edge of cycle %0d never seen", trail_name(t), defect_name(b),
                             pending[t][b][0].cycle));
    check_defect_registers();
    for (int t = 0; t < trails(); t++)
      if (delay_max[t] >= 0)
        $display("%s defect edge delay %0d to %0d cycles", trail_name(t), delay_min[t],
                 delay_max[t]);
    $display("trail checks: %0d raw edges, %0d correlated cycles, %0d registers, %0d BDI bytes",
             raw_edges_checked, correlated_checks, register_checks, tx_bdi_checks);
    expect_model(raw_edges_checked >= min_edges,
                 $sformatf("%0d defect edges were compared, at least %0d wanted",
                           raw_edges_checked, min_edges));
    expect_model(correlated_checks > 0, "correlated defects were compared");
  endtask

  // Random BIP-8 errors on every trail for the next frame built
  function void random_bip_errors(input int percent);
    for (int t = 0; t < MAX_TRAILS; t++)
      env.far_end.bip_error[t] = ($urandom_range(99) < percent) ? 8'($urandom) : 8'h00;
  endfunction

endclass
