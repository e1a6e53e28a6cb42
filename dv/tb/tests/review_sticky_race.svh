// Slot-held register writes swept across a trail slot, against sticky bits, irq and dTIM
typedef enum int {
  RACE_CLEAR_ALL,  // W1C of every sticky bit, the slot's own bit included
  RACE_CLEAR_OTHERS,  // W1C of every bit but the one the slot sets
  RACE_MASK,
  RACE_TIM_MASK
} race_op_e;

localparam int RACE_OPS = 4;

typedef struct {
  longint cycle;
  bit     value;
} irq_edge_t;

function automatic string race_op_name(input race_op_e op);
  case (op)
    RACE_CLEAR_ALL: return "sticky clear of every bit";
    RACE_CLEAR_OTHERS: return "sticky clear of the other bits";
    RACE_MASK: return "mask write";
    default: return "TIM-mask write";
  endcase
endfunction

class review_sticky_race extends trail_test_base;
  localparam int OFFSET_FIRST = -8;
  localparam int OFFSET_LAST = TRAIL_SLOT_CYCLES + 4;
  localparam int REQUEST_FIRST = -2;  // request cycles that the sweep must reach
  localparam int REQUEST_LAST = TRAIL_SLOT_CYCLES + 1;
  localparam longint FULL_RATE_FRAME = FRAME_WORDS;  // cycles per frame with no gaps
  localparam longint SLOT_DONE_CYCLES = TRAIL_SLOT_CYCLES + 8;
  localparam int ROW_READ_CYCLE = 2;  // slot cycle that reads the configuration row
  localparam int WRITE_BACK_CYCLE = 9;  // slot cycle that writes it back

  // FAR-END SCHEDULE OF THE TRAIL UNDER TEST
  // SM runs a ten-frame cycle of its IAE and BDI bits, PM and TCM a three-frame
  // STAT cycle (LCK, AIS, normal) accepted after one frame. Trial phases are
  // the frames whose slot changes exactly one defect.
  int             under_test = -1;
  bit             cycling;
  int             period;
  int             phase_counter;
  int             phase_of_mfas                              [MF_FRAMES];
  longint         phase_cycle                                [MF_FRAMES];
  logic   [7:0]   phase_sets                                 [int];

  // MONITOR
  longint         slot_start                                 [MAX_TRAILS];
  mfas_t          slot_mfas                                  [MAX_TRAILS];
  longint         change_cycles                              [$];
  trail_defects_t raw_seen;
  longint         ready_cycle;
  longint         request_cycle;
  irq_edge_t      irq_edges                                  [$];

  // TIM MASK SWEEP
  // The expected TTI differs from the received one in byte tim_index only,
  // so that byte alone decides dTIM at each multiframe end.
  int             tim_index;
  int             tim_field;

  // RESULTS
  int             trials;
  int             set_wins;
  int             clears_after;
  int             others_cleared;
  int             wait_max;
  int             irq_edges_checked;
  int             irq_rises_checked;
  int             tim_trials;
  int             tim_in_slot;
  int             tim_next_slot;
  int             tim_changes;
  bit             request_offsets                            [MAX_TRAILS][RACE_OPS][int];
  bit             tim_request_offsets                        [MAX_TRAILS][int];

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 4_000_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    foreach (slot_start[t]) slot_start[t] = -1;
    foreach (phase_cycle[m]) phase_cycle[m] = -1;
  endfunction


  // Mask bits of the defects the level has
  function logic [7:0] own_defects(input int t);
    if (t == TRAIL_SM) return 8'hF0;
    if (t == TRAIL_PM) return 8'hCE;
    return 8'hFF;
  endfunction

  // MONITOR
  // Sampled after the APB master has looked at PREADY, so both count cycles alike
  task monitor();
    bit request_valid = 0;
    bit irq_seen = 0;
    forever begin
      @(negedge vif.clk);
      #0.6ns;
      if (vif.slot.start && vif.slot.overhead) begin
        int t = trail_of_slot(vif.slot.id);
        if (t >= 0) begin
          slot_start[t] = env.cycle;
          slot_mfas[t]  = vif.slot.mfas;
        end
      end
      if (under_test >= 0 && vif.status.raw[under_test] !== raw_seen) begin
        change_cycles.push_back(env.cycle);
        raw_seen = vif.status.raw[under_test];
      end
      if (vif.apb_req.psel && vif.apb_req.penable && vif.apb_rsp.pready) ready_cycle = env.cycle;
      if (vif.trail_reg_req.valid && !request_valid) request_cycle = env.cycle;
      request_valid = vif.trail_reg_req.valid;
      if (vif.irq !== irq_seen) irq_edges.push_back('{cycle: env.cycle, value: vif.irq});
      irq_seen = vif.irq;
    end
  endtask

  // FAR END
  task drive_far_end();
    forever begin
      apply_phase();
      next_far_frame();
    end
  endtask

  // Sets the frame built next, whose MFAS is far_end.mfas
  function void apply_phase();
    int phase;
    if (under_test < 0 || !cycling) return;
    phase = phase_counter % period;
    phase_counter++;
    phase_of_mfas[env.far_end.mfas] = phase;
    phase_cycle[env.far_end.mfas] = env.cycle;
    if (under_test == TRAIL_SM) begin
      env.far_end.sm_iae = phase <= 4;
      env.far_end.bdi[TRAIL_SM] = phase >= 2 && phase <= 6;
    end else begin
      env.far_end.stat[under_test] = (phase == 0) ? STAT_LCK : (phase == 1) ? STAT_AIS : STAT_NORMAL;
    end
  endfunction

  function void select_trail(input int t);
    phase_sets.delete();
    if (t == TRAIL_SM) begin
      period = 10;
      phase_sets[1] = 8'(1 << DEFECT_BDI);
      phase_sets[4] = 8'(1 << DEFECT_IAE);
      phase_sets[6] = 8'(1 << DEFECT_BDI);
      phase_sets[9] = 8'(1 << DEFECT_IAE);
    end else begin
      period = 3;
      phase_sets[0] = 8'(1 << DEFECT_LCK);
      phase_sets[2] = 8'(1 << DEFECT_AIS);
    end
    phase_counter = 0;
    raw_seen = vif.status.raw[t];
    under_test = t;
    cycling = 1'b1;
  endfunction

  // The far end stops changing defects, and the monitor keeps watching
  function void release_trail(input int t);
    cycling = 1'b0;
    env.far_end.sm_iae = 1'b0;
    env.far_end.bdi[t] = 1'b0;
    env.far_end.stat[t] = STAT_NORMAL;
  endfunction

  // REGISTER ACCESS
  function bit slot_held(input reg_addr_t address);
    return (address >= REG_TIM_MASK && address < REG_TIM_MASK + 4 * MAX_TRAILS) ||
           (address >= REG_DEFECT_STICKY && address < REG_DEFECT_STICKY + 4 * MAX_TRAILS) ||
           (address >= REG_DEFECT_MASK && address < REG_DEFECT_MASK + 4 * MAX_TRAILS);
  endfunction

  function void check_wait(input reg_addr_t address);
    int waited = env.apb.last_wait_cycles;
    if (slot_held(address)) begin
      if (waited > wait_max) wait_max = waited;
      if (waited < SLOT_HELD_WAIT_MIN || waited > SLOT_HELD_WAIT_MAX)
        env.fail($sformatf("access to 0x%04h waited %0d cycles, bounds %0d to %0d", address,
                           waited, SLOT_HELD_WAIT_MIN, SLOT_HELD_WAIT_MAX));
    end else if (waited != REGISTER_WAIT) begin
      env.fail($sformatf("access to 0x%04h waited %0d cycles, expected %0d", address, waited,
                         REGISTER_WAIT));
    end
  endfunction

  task write_checked(input reg_addr_t address, input logic [31:0] data);
    env.apb.write(address, data);
    check_wait(address);
  endtask

  task read_checked(input reg_addr_t address, output logic [31:0] data);
    env.apb.read(address, data);
    check_wait(address);
  endtask

  // Every register of the trail against the model, and irq
  task compare_registers(input int t, input string what);
    logic [31:0] value;
    logic [31:0] own = {24'h0, own_defects(t)};
    reg_addr_t   offset = reg_addr_t'(4 * t);
    read_checked(REG_DEFECT_STICKY + offset, value);
    if (value != {24'h0, model.sticky[t]})
      env.fail($sformatf("%s: %s DEFECT_STICKY %08h, expected %02h", what, trail_name(t), value,
                         model.sticky[t]));
    read_checked(REG_DEFECT_MASK + offset, value);
    if ((value & (own | 32'hFFFF_FF00)) != {24'h0, model.defect_mask[t]})
      env.fail($sformatf("%s: %s DEFECT_MASK %08h, expected %02h in bits %02h", what,
                         trail_name(t), value, model.defect_mask[t], own[7:0]));
    read_checked(REG_TIM_MASK + offset, value);
    if (value != {29'h0, model.tim_mask[t]})
      env.fail($sformatf("%s: %s TIM_MASK %08h, expected %0h", what, trail_name(t), value,
                         model.tim_mask[t]));
    read_checked(REG_IRQ_SUMMARY, value);
    if (value != {16'h0, 8'(model.defect_summary()), 8'h0})
      env.fail($sformatf("%s: IRQ_SUMMARY %08h, expected trail bits %02h", what, value,
                         model.defect_summary()));
    if (vif.irq !== (model.defect_summary() != '0))
      env.fail($sformatf("%s: irq %0d with trail summary %02h", what, vif.irq,
                         model.defect_summary()));
    read_checked(REG_DEFECT_STATUS + offset, value);
    if (value != {16'h0, model.correlated(t), model.raw[t]})
      env.fail($sformatf("%s: %s DEFECT_STATUS %08h, expected raw %08b correlated %08b", what,
                         trail_name(t), value, model.raw[t], model.correlated(t)));
  endtask

  // IRQ EDGES
  // Expected edges are built from the summary after each commit: a register
  // write moves irq in the cycle after its PREADY, and a slot in the cycle
  // after its status change, because the summary flop and the raw defect
  // flops load at the same write-back.
  function void add_level(inout irq_edge_t edges[$], inout bit level, input longint cycle,
                          input bit value);
    if (value != level) edges.push_back('{cycle: cycle, value: value});
    level = value;
  endfunction

  function bit other_trails_summary(input int t);
    logic [MAX_TRAILS-1:0] summary = model.defect_summary();
    summary[t] = 1'b0;
    return summary != '0;
  endfunction

  function string edge_list(input irq_edge_t edges[$], input longint base);
    string text = "";
    foreach (edges[i])
      text = {text, $sformatf(" %s at %0d", edges[i].value ? "rise" : "fall", edges[i].cycle - base)};
    return text == "" ? " none" : text;
  endfunction

  // Edges seen since irq_edges was emptied, cycles printed from base
  function void check_irq_edges(input irq_edge_t expected[$], input longint base,
                                input string what);
    bit same = expected.size() == irq_edges.size();
    foreach (expected[i])
      if (same && (expected[i].cycle != irq_edges[i].cycle ||
                   expected[i].value != irq_edges[i].value))
        same = 0;
    if (!same)
      env.fail($sformatf("%s: irq edges%s, expected%s", what, edge_list(irq_edges, base),
                         edge_list(expected, base)));
    irq_edges_checked += expected.size();
  endfunction

  // PREADY comes one cycle after the commit, so a write committed between the
  // slot's row read and its write-back would show PREADY in slot cycles 3 to 10
  function void check_commit(input longint target, input string what);
    if (ready_cycle > target + ROW_READ_CYCLE && ready_cycle <= target + WRITE_BACK_CYCLE + 1)
      env.fail($sformatf("%s: PREADY at slot cycle %0d, so the write was committed between the slot's row read and its write-back",
                         what, ready_cycle - target));
  endfunction

  // ONE TRIAL
  // The trial frame is the first one after the latest slot of the trail whose
  // phase is a trial phase. Its slot starts one full-rate frame after the
  // previous slot.
  task trial(input int t, input race_op_e op, input int offset);
    longint      target;
    longint      change = -1;
    longint      seen;
    mfas_t       mfas;
    logic [ 7:0] predicted;
    logic [ 7:0] sets;
    logic [ 7:0] bits;
    logic [ 7:0] value;
    logic [31:0] data;
    reg_addr_t   address;
    string       what;
    logic [ 7:0] sticky_before;
    logic [ 7:0] mask_before;
    logic [ 7:0] sticky_after;
    logic [ 7:0] mask_after;
    bit          level;
    bit          other;
    irq_edge_t   edges[$];

    forever begin
      seen = slot_start[t];
      while (env.cycle < seen + SLOT_DONE_CYCLES) env.wait_cycles(1);
      mfas = slot_mfas[t] + 8'd1;
      if (phase_cycle[mfas] > seen - 2 * FULL_RATE_FRAME && phase_sets.exists(phase_of_mfas[mfas]))
        break;
      while (slot_start[t] == seen) env.wait_cycles(1);
    end
    target = seen + FULL_RATE_FRAME;
    predicted = phase_sets[phase_of_mfas[mfas]];
    change_cycles.delete();

    // The slot's own bit is cleared beforehand, so that its set is seen
    if (op != RACE_CLEAR_ALL) begin
      write_checked(REG_DEFECT_STICKY + reg_addr_t'(4 * t), {24'h0, predicted});
      model.clear_sticky(t, predicted);
    end
    expect_model(model.last_index[t] == int'(mfas - 8'd1) % TTI_BYTES,
                 "the model has not yet served the trial slot");
    sticky_before = model.sticky[t];
    mask_before = model.defect_mask[t];

    // irq is followed from here, well before the slot
    env.wait_cycles(2);
    irq_edges.delete();
    other = other_trails_summary(t);
    level = other || (sticky_before & mask_before) != '0;
    if (vif.irq !== level)
      env.fail($sformatf("%s %s at offset %0d: irq %0d ahead of the trial, expected %0d",
                         trail_name(t), race_op_name(op), offset, vif.irq, level));

    case (op)
      RACE_CLEAR_ALL: begin
        bits = 8'hFF;
        address = REG_DEFECT_STICKY;
      end
      RACE_CLEAR_OTHERS: begin
        bits = ~predicted;
        address = REG_DEFECT_STICKY;
      end
      RACE_MASK: begin
        value = 8'($urandom) & own_defects(t);
        address = REG_DEFECT_MASK;
      end
      default: begin
        do value = 8'($urandom_range(7)); while (value[2:0] == model.tim_mask[t]);
        address = REG_TIM_MASK;
      end
    endcase
    address += reg_addr_t'(4 * t);
    data = (op == RACE_CLEAR_ALL || op == RACE_CLEAR_OTHERS) ? {24'h0, bits} : {24'h0, value};

    if (env.cycle > target + offset)
      env.fail($sformatf("test timing: trial at offset %0d planned too late (cycle %0d, slot %0d)",
                         offset, env.cycle, target));
    while (env.cycle < target + offset) env.wait_cycles(1);
    ready_cycle = -1;
    request_cycle = -1;
    write_checked(address, data);
    while (env.cycle < target + SLOT_DONE_CYCLES || env.cycle < ready_cycle + 3)
      env.wait_cycles(1);

    // The slot ran where it was expected and changed the defect
    if (slot_start[t] != target)
      env.fail($sformatf("test timing: %s slot started at cycle %0d, expected %0d", trail_name(t),
                         slot_start[t], target));
    if (ready_cycle < 0) env.fail("test timing: the trial write's PREADY was not seen");
    foreach (change_cycles[i])
      if (change < 0 && change_cycles[i] >= target - 2) change = change_cycles[i];
    if (change < 0)
      env.fail($sformatf("%s raw defects did not change in the slot of cycle %0d", trail_name(t),
                         target));
    sets = model.slot_sets[t];
    expect_model(sets == predicted, $sformatf("%s slot of MFAS %0d sets sticky %02h, planned %02h",
                                              trail_name(t), mfas, sets, predicted));
    expect_model(model.sticky[t] == (sticky_before | sets),
                 "the model's sticky bits before the trial write are known");
    if (request_cycle >= 0)
      request_offsets[t][op == RACE_CLEAR_OTHERS ? RACE_CLEAR_ALL : op][int'(request_cycle - target)] = 1;

    // Outcome from the rule: a clear whose PREADY is no later than the status
    // change was committed before the slot read the row
    what = $sformatf("%s %s at offset %0d, PREADY %0d, status change %0d", trail_name(t),
                     race_op_name(op), offset, ready_cycle - target, change - target);
    check_commit(target, what);
    case (op)
      RACE_CLEAR_ALL, RACE_CLEAR_OTHERS: begin
        if ((model.sticky[t] & bits & ~sets) != '0) others_cleared++;
        if (ready_cycle <= change) begin
          model.sticky[t] = (model.sticky[t] & ~bits) | sets;
          set_wins++;
        end else begin
          model.clear_sticky(t, bits);
          clears_after++;
        end
      end
      RACE_MASK: model.defect_mask[t] = value;
      default: begin
        if (ready_cycle <= change) begin
          if (!model.tim_mask_in_last_slot(t, value[2:0]))
            env.fail($sformatf("%s: the model cannot apply the mask to its closing slot", what));
        end else begin
          model.tim_mask[t] = value[2:0];
        end
        env.tim_mask[t] = value[2:0];
        env.tim_mask_written[t] = value[2:0];
      end
    endcase
    if (env.verbose) $display("cycle %0d: %s", env.cycle, what);

    // irq over the trial, from the two commits in the order they were made
    sticky_after = sticky_before;
    mask_after = mask_before;
    if (ready_cycle > change) begin
      sticky_after |= sets;
      if ((sticky_after & mask_after) != '0 && !level) irq_rises_checked++;
      add_level(edges, level, change + 1, other || (sticky_after & mask_after) != '0);
    end
    if (op == RACE_MASK) mask_after = value;
    else if (op != RACE_TIM_MASK) sticky_after &= ~bits;
    add_level(edges, level, ready_cycle + 1, other || (sticky_after & mask_after) != '0);
    if (ready_cycle <= change) begin
      sticky_after |= sets;
      if ((sticky_after & mask_after) != '0 && !level) irq_rises_checked++;
      add_level(edges, level, change + 1, other || (sticky_after & mask_after) != '0);
    end
    expect_model(sticky_after == model.sticky[t] && mask_after == model.defect_mask[t],
                 $sformatf("%s: the irq steps end in the model's state", what));
    check_irq_edges(edges, target, what);
    compare_registers(t, what);
    trials++;
  endtask

  // TIM MASK AGAINST dTIM
  // Returns after the trail's next slot whose MFAS ends in index (any slot for
  // a negative index), with its start
  task wait_slot_at(input int t, input int index, output longint start);
    forever begin
      longint seen = slot_start[t];
      while (slot_start[t] == seen) env.wait_cycles(1);
      while (env.cycle < slot_start[t] + SLOT_DONE_CYCLES) env.wait_cycles(1);
      if (index < 0 || int'(slot_mfas[t]) % TTI_BYTES == index) break;
    end
    start = slot_start[t];
  endtask

  // One expected byte differs, its field is not compared, and only dTIM can
  // raise irq
  task tim_setup(input int t);
    tti_t       expected;
    logic [2:0] mask = 3'($urandom_range(7));
    longint     seen;
    int         closed;
    tim_field = $urandom_range(2);
    if (tim_field == 2) tim_index = $urandom_range(TTI_BYTES - 2, 32);
    else tim_index = $urandom_range(16 * tim_field + 15, 16 * tim_field);
    for (int i = 0; i < TTI_BYTES; i++) expected[i] = env.far_end.tti[t][i];
    expected[tim_index] ^= 8'($urandom_range(255, 1));
    write_expected(t, expected);

    mask[tim_field] = 1'b0;
    wait_slot_at(t, -1, seen);
    write_checked(REG_TIM_MASK + reg_addr_t'(4 * t), {29'h0, mask});
    model.tim_mask[t] = mask;
    env.tim_mask[t] = mask;
    env.tim_mask_written[t] = mask;
    write_checked(REG_DEFECT_MASK + reg_addr_t'(4 * t), 32'(1 << DEFECT_TIM));
    model.defect_mask[t] = 8'(1 << DEFECT_TIM);

    closed = model.multiframes_closed[t];
    while (model.multiframes_closed[t] < closed + 2) env.wait_cycles(1);
    wait_slot_at(t, TTI_BYTES - 1, seen);
    expect_model(model.raw[t] == '0, $sformatf("%s has no defect before the TIM_MASK sweep",
                                               trail_name(t)));
    compare_registers(t, $sformatf("%s before the TIM_MASK sweep", trail_name(t)));
  endtask

  // The mask bit of the differing byte's field flips at one cycle of that
  // byte's slot. dTIM at the end of the multiframe follows the new bit if the
  // write was committed before the slot read its row, and the old one if not.
  task tim_trial(input int t, input int offset);
    longint      previous;
    longint      target;
    longint      close;
    longint      change;
    logic [ 2:0] mask = 3'($urandom_range(7));
    bit          in_slot;
    bit          tim_before;
    bit          expected_tim;
    bit          level;
    irq_edge_t   edges[$];
    string       what;

    wait_slot_at(t, (tim_index + TTI_BYTES - 1) % TTI_BYTES, previous);
    target = previous + FULL_RATE_FRAME;
    mask[tim_field] = !model.tim_mask[t][tim_field];
    if (env.cycle > target + offset)
      env.fail($sformatf("test timing: TIM_MASK trial at offset %0d planned too late", offset));
    while (env.cycle < target + offset) env.wait_cycles(1);
    ready_cycle = -1;
    request_cycle = -1;
    write_checked(REG_TIM_MASK + reg_addr_t'(4 * t), {29'h0, mask});
    while (env.cycle < target + SLOT_DONE_CYCLES || env.cycle < ready_cycle + 3)
      env.wait_cycles(1);

    if (slot_start[t] != target || int'(slot_mfas[t]) % TTI_BYTES != tim_index)
      env.fail($sformatf("test timing: %s slot of TTI byte %0d started at cycle %0d, expected %0d",
                         trail_name(t), tim_index, slot_start[t], target));
    if (ready_cycle < 0) env.fail("test timing: the TIM_MASK write's PREADY was not seen");
    if (request_cycle >= 0) tim_request_offsets[t][int'(request_cycle - target)] = 1;
    in_slot = ready_cycle <= target + ROW_READ_CYCLE;
    what = $sformatf("%s TIM_MASK %0h to %0h at offset %0d of the slot of TTI byte %0d, PREADY %0d",
                     trail_name(t), model.tim_mask[t], mask, offset, tim_index,
                     ready_cycle - target);
    check_commit(target, what);
    expected_tim = in_slot ? mask[tim_field] : model.tim_mask[t][tim_field];
    expect_model(model.last_index[t] == tim_index, "the model's latest slot is the trial slot");
    if (in_slot) begin
      if (!model.tim_mask_in_last_slot(t, mask))
        env.fail($sformatf("%s: the model cannot apply the mask to its closing slot", what));
      tim_in_slot++;
    end else begin
      model.tim_mask[t] = mask;
      tim_next_slot++;
    end
    env.tim_mask[t] = mask;
    env.tim_mask_written[t] = mask;

    // Sticky bits cleared, so that a dTIM change at the multiframe end raises irq
    irq_edges.delete();
    change_cycles.delete();
    level = model.defect_summary() != '0;
    write_checked(REG_DEFECT_STICKY + reg_addr_t'(4 * t), 32'hFF);
    model.clear_sticky(t, 8'hFF);
    add_level(edges, level, ready_cycle + 1, model.defect_summary() != '0);
    tim_before = model.raw[t].tim;

    wait_slot_at(t, TTI_BYTES - 1, close);
    what = $sformatf("%s, multiframe end at cycle %0d", what, close - target);
    expect_model(model.raw[t].tim == expected_tim,
                 $sformatf("%s: the model's dTIM is %0d, the rule gives %0d", what,
                           model.raw[t].tim, expected_tim));
    if (vif.status.raw[t].tim !== expected_tim)
      env.fail($sformatf("%s: dTIM %0d after the multiframe end, expected %0d", what,
                         vif.status.raw[t].tim, expected_tim));
    if (expected_tim != tim_before) begin
      change = change_cycles.size() > 0 ? change_cycles[0] : -1;
      if (change_cycles.size() != 1 || change < close || change >= close + TRAIL_SLOT_CYCLES)
        env.fail($sformatf("%s: dTIM did not change once in the slot that closes the multiframe (%0d changes, first at %0d)",
                           what, change_cycles.size(), change - close));
      if (model.defect_summary() != '0 && !level) irq_rises_checked++;
      add_level(edges, level, change + 1, model.defect_summary() != '0);
      tim_changes++;
    end else if (change_cycles.size() > 0) begin
      env.fail($sformatf("%s: raw defects changed at cycle %0d with dTIM steady", what,
                         change_cycles[0] - close));
    end
    check_irq_edges(edges, close, what);
    if (env.verbose) $display("cycle %0d: %s", env.cycle, what);
    compare_registers(t, what);
    tim_trials++;
  endtask

  task tim_sweep(input int t);
    string  missing = "";
    longint seen;
    tim_setup(t);
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) tim_trial(t, offset);
    for (int cycle = REQUEST_FIRST; cycle <= REQUEST_LAST; cycle++)
      if (!tim_request_offsets[t].exists(cycle)) missing = {missing, $sformatf(" %0d", cycle)};
    if (missing != "")
      env.fail($sformatf("%s TIM_MASK against dTIM: no request raised at slot cycles%s",
                         trail_name(t), missing));

    // The trail's summary is closed again for the next trail
    wait_slot_at(t, -1, seen);
    write_checked(REG_DEFECT_MASK + reg_addr_t'(4 * t), 32'h0);
    model.defect_mask[t] = '0;
    env.wait_cycles(3);
    compare_registers(t, $sformatf("%s after the TIM_MASK sweep", trail_name(t)));
  endtask

  task run_trail(input int t);
    longint seen;
    select_trail(t);
    env.wait_cycles((2 * period + 3) * FRAME_CYCLES);
    seen = slot_start[t];
    while (slot_start[t] == seen || env.cycle < slot_start[t] + SLOT_DONE_CYCLES)
      env.wait_cycles(1);
    compare_registers(t, $sformatf("%s before the sweep", trail_name(t)));
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++)
      for (int op = 0; op < RACE_OPS; op++) trial(t, race_op_e'(op), offset);
    release_trail(t);

    // The sweep reached every cycle of the slot with the request itself
    for (int op = 0; op < RACE_OPS; op++) begin
      string missing = "";
      if (op == RACE_CLEAR_OTHERS) continue;
      for (int cycle = REQUEST_FIRST; cycle <= REQUEST_LAST; cycle++)
        if (!request_offsets[t][op].exists(cycle)) missing = {missing, $sformatf(" %0d", cycle)};
      if (missing != "")
        env.fail($sformatf("%s %s: no request raised at slot cycles%s", trail_name(t),
                           race_op_name(race_op_e'(op)), missing));
    end

    // Defects of the released far end settle before the TIM_MASK sweep
    env.wait_frames(8);
    tim_sweep(t);
  endtask

  virtual task body();
    int list[$] = '{TRAIL_SM, TRAIL_PM};
    env.gap.mode = GAP_FULL;
    for (int t = 0; t < MAX_TRAILS; t++) env.ctrl.trail[t].mode = MODE_MONITOR;
    env.ctrl.persist.stat_persist = 4'd1;
    env.ctrl.persist.lof_frames = 12'd16;
    env.ctrl.persist.lom_frames = 12'd16;
    configure_all();
    start_checks();
    fork
      monitor();
      drive_far_end();
    join_none
    wait_in_frame(6);
    env.wait_frames(2);
    if (trails() > 2) list.push_back($urandom_range(trails() - 1, 2));
    foreach (list[i]) run_trail(list[i]);
    $display("A1: %0d trials, %0d clears lost to the slot's set, %0d clears after it, %0d cleared other bits, longest wait %0d cycles",
             trials, set_wins, clears_after, others_cleared, wait_max);
    $display("TIM_MASK against dTIM: %0d trials, %0d taken in the slot, %0d in the next slot, %0d dTIM changes",
             tim_trials, tim_in_slot, tim_next_slot, tim_changes);
    $display("irq: %0d edges timed, %0d rises after a defect sticky bit", irq_edges_checked,
             irq_rises_checked);
    expect_model(set_wins > 0 && clears_after > 0, "the sweep met both outcomes of a sticky clear");
    expect_model(tim_in_slot > 0 && tim_next_slot > 0,
                 "the TIM_MASK sweep met both outcomes of the write");
    expect_model(tim_changes > 0 && irq_rises_checked > 0,
                 "dTIM changed and irq rose after defect sticky bits");
    finish_checks(trials);
  endtask
endclass
