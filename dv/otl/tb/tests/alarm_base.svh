// Alarm alarms and base class of the alarm, counter, register and reset tests.

typedef struct {
  bit     value;
  longint cycle;
} alarm_change_t;

localparam longint NO_OFFSET = -1000000;

// ALARM CHECKER
// Runs the alarm model on the port inputs of each cycle and holds the
// design's lane status, block status and error pulses against it. It also
// keeps the sticky bits, the summary and the latched counters that the
// register block must show, from the status and pulses it has checked.
class bdo_otl_alarm_checker extends bdo_otl_observer;
  virtual bdo_otl_tb_if vif;
  bdo_otl_env env;
  bdo_otl_alarm_model model;
  bit verbose;
  bit checking = 1;  // cleared while a test changes the timing under the model

  bit active;
  bit dut_value[ALARM_SLOTS];
  bdo_otl_alarm_edge pending[ALARM_SLOTS][$];
  alarm_change_t changes[ALARM_SLOTS][$];
  bdo_otl_alarm_edge awaiting[$];  // seen before the late view gave hi
  lane_error_event_t model_errors[OTL_LANES][LANE_ERROR_KINDS][$];
  longint dut_pulses[OTL_LANES][LANE_ERROR_KINDS][$];

  // Results
  int edges_matched[ALARM_SIGNALS];
  int slot_matched[ALARM_SLOTS];
  longint delay_min[ALARM_SIGNALS];
  longint delay_max[ALARM_SIGNALS];
  int pulses_matched[LANE_ERROR_KINDS];
  int stop_pulses_matched;  // of them, from stopped periods at the fixed offset
  int optional_dropped;
  longint tick_offset = NO_OFFSET;
  longint stop_offset = NO_OFFSET;
  longint model_ticks[$];
  longint model_stops[PHY_LANES][$];
  int ticks_checked;
  int stops_checked;

  // New PERIOD. From a FRAME_CTRL write until the design's first tick after
  // relearn_after the period tick is not compared. In that cycle the model
  // takes the new period, restarted there, and the tick offset is learned
  // again within the usual bound.
  bit relearn;
  int unsigned new_period;
  longint relearn_after = -1;
  longint relearned_at = -1;
  int numbers_checked;

  // Latched counters as the register block must hold them
  int pulse_count[OTL_LANES][LANE_ERROR_KINDS];
  int latched[OTL_LANES][LANE_ERROR_KINDS];
  longint latch_due;
  longint walk_end;
  longint latch_cycles[$];
  int latches_made;

  // Sticky bits, masks and interrupt
  logic [31:0] block_sticky;
  logic [31:0] block_unsure;  // set close to a clear
  logic [5:0] lane_sticky[OTL_LANES];
  logic [5:0] lane_unsure[OTL_LANES];
  logic [31:0] block_mask;
  logic [5:0] lane_mask;
  longint clear_from = -1;  // a W1C or mask write is in flight
  otl_block_status_t block_before;
  lane_status_t lane_before[OTL_LANES];
  longint irq_wrong_since = -1;
  longint irq_tolerance = 3;
  longint latched_event = -1;  // cycle of COUNTERS_LATCHED

  function new(input virtual bdo_otl_tb_if vif, input bdo_otl_env env,
               input bdo_otl_alarm_model model);
    this.vif   = vif;
    this.env   = env;
    this.model = model;
    for (int sig = 0; sig < ALARM_SIGNALS; sig++) begin
      edges_matched[sig] = 0;
      delay_min[sig] = 64'h7FFF_FFFF;
      delay_max[sig] = -64'h7FFF_FFFF;
    end
    for (int k = 0; k < LANE_ERROR_KINDS; k++) pulses_matched[k] = 0;
    for (int slot = 0; slot < ALARM_SLOTS; slot++) slot_matched[slot] = 0;
    clear_state();
  endfunction

  function void fail(input string message);
    env.fail(message);
  endfunction

  function void clear_state();
    active = 0;
    for (int slot = 0; slot < ALARM_SLOTS; slot++) begin
      dut_value[slot] = 0;
      pending[slot].delete();
      changes[slot].delete();
    end
    for (int p = 0; p < OTL_LANES; p++) begin
      dut_value[model.slot_of(ALARM_OOF, p)] = 1;
      dut_value[model.slot_of(ALARM_OOR, p)] = 1;
    end
    dut_value[model.slot_of(ALARM_OOL, ALARM_BLOCK)] = 1;
    awaiting.delete();
    model_ticks.delete();
    for (int phy = 0; phy < PHY_LANES; phy++) model_stops[phy].delete();
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
      model_errors[p][k].delete();
      dut_pulses[p][k].delete();
      pulse_count[p][k] = 0;
      latched[p][k] = 0;
    end
    latch_due = -1;
    walk_end  = 0;
    latch_cycles.delete();
    block_sticky = '0;
    block_unsure = '0;
    block_mask = '0;
    lane_mask = '0;
    block_before = '0;
    for (int p = 0; p < OTL_LANES; p++) begin
      lane_sticky[p] = '0;
      lane_unsure[p] = '0;
      lane_before[p] = '0;
    end
    clear_from = -1;
    irq_wrong_since = -1;
    latched_event = -1;
    tick_offset = NO_OFFSET;
    stop_offset = NO_OFFSET;
  endfunction

  virtual function void reset(input longint cycle);
    model.reset();
    model.reset_config();
    clear_state();
    checking = 1;
  endfunction

  // DESIGN VALUES
  function bit lane_bit(input lane_status_t status, input int sig);
    case (sig)
      ALARM_OOF: return status.oof;
      ALARM_LOF: return status.lof;
      ALARM_OOR: return status.oor;
      ALARM_LOR: return status.lor;
      ALARM_OOLLM: return status.oollm;
      default: return status.oomfas;
    endcase
  endfunction

  function bit block_bit(input int sig);
    case (sig)
      ALARM_OOL: return vif.block_status.ool;
      ALARM_LOL: return vif.block_status.lol;
      ALARM_HIGH_SKEW: return vif.block_status.high_skew;
      ALARM_MAP_VALID: return vif.map_valid;
      default: return vif.duplicate;
    endcase
  endfunction

  function bit dut_bit(input int sig, input int lane);
    if (lane == ALARM_BLOCK) return block_bit(sig);
    return lane_bit(vif.lane_status[lane], sig);
  endfunction

  // SAMPLE
  virtual function void sample (input longint cycle);
    if (cycle < env.accept_from || !checking) return;
    if (!active) begin
      active = 1;
      check_reset_values();
      walk_end = cycle + COUNTER_WALK_CYCLES - 1;
    end
    model.step(cycle, vif.lane_rx, vif.one_second);
    collect(cycle);
    check_signals(cycle);
    check_pulses(cycle);
    check_ticks(cycle);
    check_numbers(cycle);
    track_latches(cycle);
    track_sticky(cycle);
    check_irq(cycle);
  endfunction

  function void check_reset_values();
    for (int p = 0; p < OTL_LANES; p++)
    if (vif.lane_status[p].oof !== 1'b1 || vif.lane_status[p].oor !== 1'b1 ||
        vif.lane_status[p].lof || vif.lane_status[p].lor || vif.lane_status[p].oollm ||
        vif.lane_status[p].oomfas)
      fail($sformatf(
           "position %0d status %b in cycle 0, expected OOF and OOR only", p, vif.lane_status[p]));
    if (vif.block_status !== otl_block_status_t'(4'b0100))
      fail($sformatf("block status %b in cycle 0, expected OOL only", vif.block_status));
  endfunction

  function void collect(input longint cycle);
    while (model.edges.size() > 0) begin
      bdo_otl_alarm_edge item = model.edges.pop_front();
      if (verbose)
        $display(
            "cycle %0d: model %s %s -> %0d [%0d, %0s]%s",
            cycle,
            alarm_where(
                item.lane
            ),
            alarm_sig_name(
                item.sig
            ),
            item.value,
            item.lo,
            item.hi_known ? $sformatf(
                "%0d", item.hi
            ) : "?",
            item.optional ? " optional" : ""
        );
      pending[model.slot_of(item.sig, item.lane)].push_back(item);
    end
    while (model.errors.size() > 0) begin
      lane_error_event_t item = model.errors.pop_front();
      model_errors[item.lane][item.kind].push_back(item);
    end
  endfunction

  // EDGES
  // A design edge matches the oldest predicted edge of its signal. It may come
  // before the model has decided, by up to the early allowance.
  function void check_signals(input longint cycle);
    longint wait_limit = model.early_cycles + 2 * model.tick_cycles + 2;
    for (int sig = 0; sig < ALARM_SIGNALS; sig++)
    for (int lane = 0; lane <= OTL_LANES; lane++) begin
      int slot;
      bit now_value;
      if ((sig < ALARM_LANE_SIGNALS) != (lane < OTL_LANES)) continue;
      slot = model.slot_of(sig, lane);
      now_value = dut_bit(sig, lane);
      if (now_value !== dut_value[slot]) begin
        if (verbose)
          $display(
              "cycle %0d: DUT %s %s -> %0d",
              cycle,
              alarm_where(
                  lane
              ),
              alarm_sig_name(
                  sig
              ),
              now_value
          );
        changes[slot].push_back('{value: now_value, cycle: cycle});
        dut_value[slot] = now_value;
      end
      while (pending[slot].size() > 0 && pending[slot][0].hi_known && cycle > pending[slot][0].hi)
      begin
        bdo_otl_alarm_edge item = pending[slot].pop_front();
        if (!item.optional)
          fail($sformatf(
               "%s of %s to %0d expected from cycle %0d to %0d (model decision %0d) did not occur",
               alarm_sig_name(
                   sig
               ),
               alarm_where(
                   lane
               ),
               item.value,
               item.lo,
               item.hi,
               item.cycle
               ));
        optional_dropped++;
      end
      while (changes[slot].size() > 0 && pending[slot].size() > 0) begin
        alarm_change_t     seen = changes[slot].pop_front();
        bdo_otl_alarm_edge item = pending[slot].pop_front();
        match_edge(item, seen);
      end
      if (changes[slot].size() > 0 && cycle - changes[slot][0].cycle > wait_limit)
        fail($sformatf(
             "%s of %s went to %0d at cycle %0d with no edge in the model",
             alarm_sig_name(
                 sig
             ),
             alarm_where(
                 lane
             ),
             changes[slot][0].value,
             changes[slot][0].cycle
             ));
    end
    for (int i = awaiting.size() - 1; i >= 0; i--) begin
      bdo_otl_alarm_edge item = awaiting[i];
      if (!item.hi_known) continue;
      if (item.seen > item.hi)
        fail($sformatf(
             "%s of %s to %0d at cycle %0d, latest allowed %0d (model decision %0d)",
             alarm_sig_name(
                 item.sig
             ),
             alarm_where(
                 item.lane
             ),
             item.value,
             item.seen,
             item.hi,
             item.cycle
             ));
      awaiting.delete(i);
    end
  endfunction

  function void match_edge(input bdo_otl_alarm_edge item, input alarm_change_t seen);
    longint delay = seen.cycle - item.cycle;
    if (item.value != seen.value)
      fail($sformatf(
           "%s of %s went to %0d at cycle %0d, the model expects %0d (decision %0d)",
           alarm_sig_name(
               item.sig
           ),
           alarm_where(
               item.lane
           ),
           seen.value,
           seen.cycle,
           item.value,
           item.cycle
           ));
    if (seen.cycle < item.lo || (item.hi_known && seen.cycle > item.hi))
      fail($sformatf(
           "%s of %s to %0d at cycle %0d, allowed from %0d to %0s (model decision %0d)",
           alarm_sig_name(
               item.sig
           ),
           alarm_where(
               item.lane
           ),
           seen.value,
           seen.cycle,
           item.lo,
           item.hi_known ? $sformatf(
               "%0d", item.hi
           ) : "the late view",
           item.cycle
           ));
    item.seen = seen.cycle;
    if (!item.hi_known) awaiting.push_back(item);
    edges_matched[item.sig]++;
    slot_matched[model.slot_of(item.sig, item.lane)]++;
    if (delay < delay_min[item.sig]) delay_min[item.sig] = delay;
    if (delay > delay_max[item.sig]) delay_max[item.sig] = delay;
  endfunction

  // ERROR PULSES
  // The errors of a stopped period keep one offset to the model's period from
  // the first one on, so the latch that counts them is known exactly.
  function longint pulse_deadline(input lane_error_event_t item);
    if (item.stopped && model.stop_pulse_offset != OFFSET_UNKNOWN)
      return item.cycle + model.stop_pulse_offset;
    return item.cycle + model.late_cycles;
  endfunction

  function void check_pulses(input longint cycle);
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
      bit pulse;
      case (k)
        LANE_ERROR_FAS: pulse = vif.lane_errors[p].fas;
        LANE_ERROR_LLM: pulse = vif.lane_errors[p].llm;
        default: pulse = vif.lane_errors[p].mfas;
      endcase
      if (pulse === 1'bx)
        fail($sformatf("%s error pulse of position %0d is X", lane_error_name(k), p));
      if (pulse) dut_pulses[p][k].push_back(cycle);
      while (dut_pulses[p][k].size() > 0 && model_errors[p][k].size() > 0) begin
        longint            seen = dut_pulses[p][k].pop_front();
        lane_error_event_t decided = model_errors[p][k].pop_front();
        if (seen < decided.cycle - model.early_cycles || seen > decided.cycle + model.late_cycles)
          fail($sformatf(
               "%s error of position %0d at cycle %0d, the model's lane frame decided at %0d",
               lane_error_name(
                   k
               ),
               p,
               seen,
               decided.cycle
               ));
        if (decided.stopped) begin
          if (model.stop_pulse_offset == OFFSET_UNKNOWN)
            model.stop_pulse_offset = seen - decided.cycle;
          else if (seen - decided.cycle != model.stop_pulse_offset)
            fail($sformatf(
                 "%s error of position %0d at cycle %0d, %0d from its stopped period, earlier %0d",
                 lane_error_name(
                     k
                 ),
                 p,
                 seen,
                 seen - decided.cycle,
                 model.stop_pulse_offset
                 ));
          stop_pulses_matched++;
        end
        pulses_matched[k]++;
      end
      if (dut_pulses[p][k].size() > 0 && cycle - dut_pulses[p][k][0] > model.early_cycles + 1)
        fail($sformatf(
             "%s error of position %0d at cycle %0d with none in the model",
             lane_error_name(
                 k
             ),
             p,
             dut_pulses[p][k][0]
             ));
      if (model_errors[p][k].size() > 0 && cycle > pulse_deadline(model_errors[p][k][0]))
        fail($sformatf(
             "%s error of position %0d decided by the model at cycle %0d never pulsed",
             lane_error_name(
                 k
             ),
             p,
             model_errors[p][k][0].cycle
             ));
    end
  endfunction

  // PERIOD AND STOP TICKS
  // Both keep one offset to the model's from the first one on.
  function void check_ticks(input longint cycle);
    for (int phy = 0; phy < PHY_LANES; phy++)
    if (model.idle[phy] == 0 && !vif.lane_rx[phy].valid) model_stops[phy].push_back(cycle);
    if (relearn) take_new_period(cycle);
    else check_period_ticks(cycle);
    check_stop_ticks(cycle);
  endfunction

  function void take_new_period(input longint cycle);
    if (!vif.period_tick || cycle <= relearn_after) return;
    model.frame_period = new_period;
    model.period_count = 0;
    model_ticks.delete();
    tick_offset  = NO_OFFSET;
    relearn      = 0;
    relearned_at = cycle;
  endfunction

  function void check_period_ticks(input longint cycle);
    if (model.period_count == 0) model_ticks.push_back(cycle);
    if (vif.period_tick) begin
      longint offset;
      if (model_ticks.size() == 0)
        fail($sformatf("period_tick at cycle %0d before the model's", cycle));
      offset = cycle - model_ticks.pop_front();
      if (tick_offset == NO_OFFSET) begin
        tick_offset = offset;
        if (offset < -model.tick_cycles || offset > model.tick_cycles + 1)
          fail(
              $sformatf(
              "period_tick %0d cycles from the model's tick, allowed %0d", offset, model.tick_cycles
              ));
      end else if (offset != tick_offset)
        fail($sformatf(
             "period_tick %0d cycles from the model's tick, earlier %0d", offset, tick_offset));
      ticks_checked++;
    end
    if (model_ticks.size() > 0 && cycle > model_ticks[0] + model.tick_cycles + 2)
      fail($sformatf("no period_tick for the model's tick at cycle %0d", model_ticks[0]));
  endfunction

  function void check_stop_ticks(input longint cycle);
    for (int phy = 0; phy < PHY_LANES; phy++) begin
      if (vif.stop_tick[phy]) begin
        longint offset;
        if (model_stops[phy].size() == 0)
          fail($sformatf(
               "stop_tick of physical lane %0d at cycle %0d with no stopped period", phy, cycle));
        offset = cycle - model_stops[phy].pop_front();
        if (stop_offset == NO_OFFSET) stop_offset = offset;
        else if (offset != stop_offset)
          fail($sformatf(
               "stop_tick of physical lane %0d %0d cycles from the model's, earlier %0d",
               phy,
               offset,
               stop_offset
               ));
        stops_checked++;
      end
      if (model_stops[phy].size() > 0 && cycle > model_stops[phy][0] + model.late_cycles)
        fail($sformatf(
             "physical lane %0d: no stop_tick for the stopped period of cycle %0d",
             phy,
             model_stops[phy][0]
             ));
    end
  endfunction

  // The accepted number, once the design and the model agree that a position is IR
  function void check_numbers(input longint cycle);
    for (int p = 0; p < OTL_LANES; p++) begin
      int slot = model.slot_of(ALARM_OOR, p);
      if (model.oof[p] || model.oor[p] || !model.settled(ALARM_OOR, p)) continue;
      if (dut_value[slot] || pending[slot].size() > 0 || changes[slot].size() > 0) continue;
      if (vif.lane_status[p].oof) continue;
      if (int'(vif.lane_status[p].number) != model.accepted[p])
        fail($sformatf(
             "position %0d accepted lane number %0d, the model %0d (far end sends lane %0d)",
             p,
             vif.lane_status[p].number,
             model.accepted[p],
             env.far_end.source[p]
             ));
      numbers_checked++;
    end
  endfunction

  // LATCHED COUNTERS
  // A strobe latches in the next cycle, or after a running walk. The latch
  // takes every pulse up to and including its own cycle.
  function void track_latches(input longint cycle);
    for (int p = 0; p < OTL_LANES; p++) begin
      if (vif.lane_errors[p].fas) pulse_count[p][LANE_ERROR_FAS]++;
      if (vif.lane_errors[p].llm) pulse_count[p][LANE_ERROR_LLM]++;
      if (vif.lane_errors[p].mfas) pulse_count[p][LANE_ERROR_MFAS]++;
    end
    if (latch_due == cycle) begin
      int unsigned limit = (32'd1 << env.cfg.error_count_bits) - 1;
      for (int p = 0; p < OTL_LANES; p++)
      for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
        latched[p][k] = pulse_count[p][k] > int'(limit) ? int'(limit) : pulse_count[p][k];
        pulse_count[p][k] = 0;
      end
      latch_cycles.push_back(cycle);
      latches_made++;
      latch_due = -1;
      walk_end = cycle + COUNTER_WALK_CYCLES;
      latched_event = cycle + 1;
    end
    if (vif.one_second && latch_due < 0)
      latch_due = (cycle + 1 > walk_end + 1) ? cycle + 1 : walk_end + 1;
  endfunction

  // STICKY BITS
  // A bit set while a clear is in flight may read either way until the next
  // clear, and a bit set outside a write is certain.
  function void set_block_sticky(input int index, input longint cycle);
    block_sticky[index] = 1'b1;
    block_unsure[index] = clear_from >= 0;
  endfunction

  function void track_sticky(input longint cycle);
    logic [3:0] block_now = {
      vif.block_status.high_skew,
      vif.block_status.lol,
      vif.block_status.ool,
      vif.block_status.aligned
    };
    logic [3:0] block_old = {
      block_before.high_skew, block_before.lol, block_before.ool, block_before.aligned
    };
    for (int i = 0; i < 4; i++) if (block_now[i] != block_old[i]) set_block_sticky(i, cycle);
    if (vif.tx_events.missing) set_block_sticky(OTL_BLOCK_TX_MISSING, cycle);
    if (vif.tx_events.unexpected) set_block_sticky(OTL_BLOCK_TX_UNEXPECTED, cycle);
    if (vif.tx_events.sof_error) set_block_sticky(OTL_BLOCK_TX_SOF_ERROR, cycle);
    if (latched_event == cycle) set_block_sticky(OTL_BLOCK_COUNTERS_LATCHED, cycle);
    block_before = vif.block_status;
    for (int p = 0; p < OTL_LANES; p++) begin
      for (int sig = 0; sig < ALARM_LANE_SIGNALS; sig++)
      if (lane_bit(vif.lane_status[p], sig) != lane_bit(lane_before[p], sig)) begin
        lane_sticky[p][sig] = 1'b1;
        lane_unsure[p][sig] = clear_from >= 0;
      end
      lane_before[p] = vif.lane_status[p];
    end
  endfunction

  function logic [OTL_LANES-1:0] lane_summary();
    logic [OTL_LANES-1:0] summary;
    for (int p = 0; p < OTL_LANES; p++) summary[p] = |(lane_sticky[p] & lane_mask);
    return summary;
  endfunction

  function logic [31:0] summary_value();
    return {7'h0, |(block_sticky & block_mask), 4'h0, lane_summary()};
  endfunction

  // Bits whose level is not settled: set close to a clear, or sticky while a mask write is in flight
  function logic [31:0] summary_unsure();
    logic [31:0] unsure = '0;
    for (int p = 0; p < OTL_LANES; p++) unsure[p] = |(lane_unsure[p] & lane_mask);
    unsure[24] = |(block_unsure & block_mask);
    return unsure;
  endfunction

  function void check_irq(input longint cycle);
    bit expected = |summary_value();
    bit unsure = |summary_unsure() || clear_from >= 0;
    if (vif.irq === expected || unsure) begin
      irq_wrong_since = -1;
      return;
    end
    if (irq_wrong_since < 0) irq_wrong_since = cycle;
    if (cycle - irq_wrong_since > irq_tolerance)
      fail($sformatf(
           "irq %0d since cycle %0d, the sticky bits and masks give %0d",
           vif.irq,
           irq_wrong_since,
           expected
           ));
  endfunction

  // A W1C or mask write starts and ends
  function void begin_write();
    clear_from = env.cycle;
  endfunction

  function void clear_block(input logic [31:0] ones);
    block_sticky = (block_sticky & ~ones) | (block_unsure & ones);
  endfunction

  function void clear_lane(input int p, input logic [5:0] ones);
    lane_sticky[p] = (lane_sticky[p] & ~ones) | (lane_unsure[p] & ones);
  endfunction

  function void end_write();
    clear_from = -1;
  endfunction

  // Every prediction is matched and nothing is on its way
  function bit settled_all();
    if (!model.quiet()) return 0;
    for (int slot = 0; slot < ALARM_SLOTS; slot++)
    if (pending[slot].size() > 0 || changes[slot].size() > 0) return 0;
    if (awaiting.size() > 0) return 0;
    for (int p = 0; p < OTL_LANES; p++)
    for (int k = 0; k < LANE_ERROR_KINDS; k++)
    if (model_errors[p][k].size() > 0 || dut_pulses[p][k].size() > 0) return 0;
    return 1;
  endfunction

  function string summary();
    string text = "alarm edges matched:";
    for (int sig = 0; sig < ALARM_SIGNALS; sig++)
    if (edges_matched[sig] > 0)
      text = {
        text,
        $sformatf(
            " %s %0d (%0d to %0d)",
            alarm_sig_name(
                sig
            ),
            edges_matched[sig],
            delay_min[sig],
            delay_max[sig]
        )
      };
    text = {
      text,
      $sformatf(
          "\nerror pulses matched: FAS %0d, LLM %0d, MFAS %0d, %0d of them from stopped periods at offset %0d; %0d latches, %0d optional edges dropped, %0d of the late view alone",
          pulses_matched[0],
          pulses_matched[1],
          pulses_matched[2],
          stop_pulses_matched,
          model.stop_pulse_offset,
          latches_made,
          optional_dropped,
          model.late_only
      )
    };
    text = {
      text,
      $sformatf(
          "\nperiod ticks %0d (offset %0d), stop ticks %0d (offset %0d), lane numbers checked %0d",
          ticks_checked,
          tick_offset,
          stops_checked,
          stop_offset,
          numbers_checked
      )
    };
    return text;
  endfunction
endclass

// TEST BASE
class alarm_base extends bdo_otl_test_base;
  bdo_otl_alarm_model   model;
  bdo_otl_alarm_checker alarms;
  longint               rx_words_at_alignment;
  int                   counter_checks;  // latches read back
  int                   model_counter_checks;  // of them, also against the model's latch
  int                   min_words_after_alignment                                         = 408;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    model = new();
    model.count_bits = int'(cfg.error_count_bits);
    alarms = new(vif, env, model);
    alarms.verbose = env.verbose;
    env.observers.push_back(alarms);
    void'($value$plusargs("late_cycles=%d", model.late_cycles));
  endfunction

  // CONFIGURATION
  // The model takes a new count once the write has completed
  task set_periods(input int unsigned lof, input int unsigned lor, input int unsigned lol);
    env.ctrl.lof_periods = integration_t'(lof);
    env.ctrl.lor_periods = integration_t'(lor);
    env.ctrl.lol_periods = integration_t'(lol);
    env.apply_ctrl();
    model.lof_periods = lof;
    model.lor_periods = lor;
    model.lol_periods = lol;
  endtask

  task short_integration();
    set_periods(short_periods, short_periods, short_periods);
  endtask

  task set_high_skew(input int unsigned words);
    logic [31:0] value;
    env.ctrl.high_skew_words = skew_t'(words);
    value = {8'h0, env.ctrl.high_skew_words, 4'h0, env.ctrl.lol_periods};
    env.apb.write(OTL_REG_ALIGN_CTRL, value);
    model.high_skew_words = words;
  endtask

  // WAITS
  task wait_lane_frames(input real count);
    env.wait_cycles(longint'(count * real'(LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT)));
  endtask

  task wait_model_aligned(input int max_lane_frames);
    longint limit = env.cycle + longint'(max_lane_frames) * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (!model.block_aligned() || !vif.block_status.aligned) begin
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf(
                 "not aligned after %0d lane frames (model %0d, DUT %0d)",
                 max_lane_frames,
                 model.block_aligned(),
                 vif.block_status.aligned
                 ));
    end
    rx_words_at_alignment = env.rx_sb.words_checked;
  endtask

  // Until every predicted edge has been seen
  task wait_settled(input longint max_cycles = 20000);
    longint limit = env.cycle + max_cycles;
    while (!alarms.settled_all()) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("alarms not settled in %0d cycles", max_cycles));
    end
  endtask

  function void expect_model(input bit condition, input string what);
    if (!condition) env.fail($sformatf("stimulus check: %s", what));
  endfunction

  // IMPAIRMENTS
  // Lane frames of a logical lane from the second frame ahead of its furthest
  // position, one mask each. A mask that changes from one lane frame to the
  // next gives an LLM or MFAS error in every one of them.
  function void corrupt_lane_frames(input int lane, input int byte_index,
                                    input logic [7:0] masks[$]);
    longint frame = 0;
    for (int s = 0; s < OTL_LANES; s++)
    if (env.far_end.source[s] == lane && env.far_end.next_word[s] / FRAME_LANE_WORDS > frame)
      frame = env.far_end.next_word[s] / FRAME_LANE_WORDS;
    frame += 2;
    foreach (masks[i]) begin
      chunk_t error;
      while (env.far_end.frame_llm(frame) % OTL_LANES != lane) frame++;
      error = chunk_t'(masks[i]) << (8 * (CHUNK_BITS / 8 - 1 - byte_index));
      if (env.far_end.chunk0_error.exists(frame)) env.far_end.chunk0_error[frame] ^= error;
      else env.far_end.chunk0_error[frame] = error;
      frame++;
    end
  endfunction

  function automatic void alternating(input int count, output logic [7:0] masks[$]);
    masks.delete();
    for (int i = 0; i < count; i++) masks.push_back(i % 2 == 0 ? 8'h01 : 8'h02);
  endfunction

  // REGISTERS
  // Every access is held to its wait bound. A counter read that starts before
  // the walk after reset has ended completes in cycle 66.
  function void check_wait(input bit write, input otl_reg_addr_t address, input longint started);
    bit     counter = !write && address >= OTL_REG_FAS_COUNT &&
                      address < OTL_REG_MFAS_COUNT + 4 * OTL_LANES;
    longint expected = counter ? OTL_COUNTER_WAIT : OTL_REGISTER_WAIT;
    if (counter && started - env.accept_from <= COUNTER_WALK_CYCLES - 2)
      expected = COUNTER_WALK_CYCLES + 2 - (started - env.accept_from);
    if (env.apb.last_wait_cycles != expected)
      env.fail($sformatf(
               "%s of 0x%04h waited %0d cycles, the bound is %0d",
               write ? "write" : "read",
               address,
               env.apb.last_wait_cycles,
               expected
               ));
  endfunction

  task read_reg(input otl_reg_addr_t address, output logic [31:0] value);
    bit     error;
    longint started = env.cycle + 1;
    env.apb.transfer(1'b0, address, '0, 4'h0, value, error);
    if (error) env.fail($sformatf("read of 0x%04h returned PSLVERR", address));
    check_wait(0, address, started);
  endtask

  task write_reg(input otl_reg_addr_t address, input logic [31:0] value);
    logic   [31:0] unused;
    bit            error;
    longint        started = env.cycle + 1;
    env.apb.transfer(1'b1, address, value, 4'hF, unused, error);
    if (error) env.fail($sformatf("write to 0x%04h returned PSLVERR", address));
    check_wait(1, address, started);
  endtask

  // W1C and mask writes keep the alarms's sticky bits and masks in step
  task clear_lane_sticky(input int p, input logic [5:0] ones);
    alarms.begin_write();
    write_reg(otl_position_reg(OTL_REG_LANE_STICKY, p), {26'h0, ones});
    alarms.clear_lane(p, ones);
    alarms.end_write();
  endtask

  task clear_block_sticky(input logic [31:0] ones);
    alarms.begin_write();
    write_reg(OTL_REG_BLOCK_STICKY, ones);
    alarms.clear_block(ones);
    alarms.end_write();
  endtask

  task set_lane_mask(input logic [5:0] mask);
    alarms.begin_write();
    write_reg(OTL_REG_LANE_MASK, {26'h0, mask});
    alarms.lane_mask = mask;
    alarms.end_write();
  endtask

  task set_block_mask(input logic [31:0] mask);
    alarms.begin_write();
    write_reg(OTL_REG_BLOCK_MASK, mask);
    alarms.block_mask = mask & 32'h0001_070F;
    alarms.end_write();
  endtask

  // Status and sticky registers against the checked probes, with no edge on its way
  task check_status_registers();
    logic [31:0] value;
    wait_settled();
    for (int p = 0; p < OTL_LANES; p++) begin
      logic [31:0] expected;
      lane_status_t status = vif.lane_status[p];
      expected = {
        16'h0,
        !status.oof && !status.oor,
        2'b00,
        (!status.oof && !status.oor) ? status.number : 5'd0,
        !status.oof,
        1'b0,
        status.oomfas,
        status.oollm,
        status.lor,
        status.oor,
        status.lof,
        status.oof
      };
      read_reg(otl_position_reg(OTL_REG_LANE_STATUS, p), value);
      if (value !== expected)
        env.fail($sformatf(
                 "LANE_STATUS of position %0d reads %08h, expected %08h", p, value, expected));
      read_reg(otl_position_reg(OTL_REG_LANE_STICKY, p), value);
      if ((value ^ {26'h0, alarms.lane_sticky[p]}) & ~{26'h0, alarms.lane_unsure[p]})
        env.fail(
            $sformatf(
            "LANE_STICKY of position %0d reads %08h, expected %02h", p, value, alarms.lane_sticky[p]
            ));
    end
    read_reg(OTL_REG_BLOCK_STATUS, value);
    if (value !== {28'h0, vif.block_status.high_skew, vif.block_status.lol, vif.block_status.ool,
                   vif.block_status.aligned})
      env.fail($sformatf("BLOCK_STATUS reads %08h, the status is %b", value, vif.block_status));
    read_reg(OTL_REG_BLOCK_STICKY, value);
    if ((value ^ alarms.block_sticky) & ~alarms.block_unsure)
      env.fail($sformatf("BLOCK_STICKY reads %08h, expected %08h", value, alarms.block_sticky));
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if ((value ^ alarms.summary_value()) & ~alarms.summary_unsure())
      env.fail($sformatf("IRQ_SUMMARY reads %08h, expected %08h", value, alarms.summary_value()));
  endtask

  // Latched counters of every position against the design's checked pulses,
  // and against the model when no error pulse may fall on either side of the
  // latch or of the one before it
  task check_counters();
    logic              [31:0] value;
    lane_count_latch_t        from_model;
    bit                       compare_model;
    if (alarms.latch_cycles.size() == 0) env.fail("check_counters before any latch");
    while (env.cycle < alarms.latch_cycles[$] + 8 ||
           (model.latches.size() > 0 && !model.latches[$].settled))
      env.wait_cycles(1);
    compare_model = model.latches.size() > 0 && model.latches[$].exact &&
                    model.latches[$].cycle == alarms.latch_cycles[$];
    counter_checks++;
    if (compare_model) model_counter_checks++;
    if (model.latches.size() > 0) from_model = model.latches[$];
    for (int p = 0; p < OTL_LANES; p++)
      for (int k = 0; k < LANE_ERROR_KINDS; k++) begin
        otl_reg_addr_t base = k == 0 ? OTL_REG_FAS_COUNT : k == 1 ? OTL_REG_LLM_COUNT : OTL_REG_MFAS_COUNT;
        read_reg(otl_position_reg(base, p), value);
        if (value != 32'(alarms.latched[p][k]))
          env.fail($sformatf(
                   "%s_COUNT of position %0d reads %0d, the pulses give %0d",
                   lane_error_name(
                       k
                   ),
                   p,
                   value,
                   alarms.latched[p][k]
                   ));
        if (compare_model && value != 32'(from_model.count[p][k]))
          env.fail($sformatf(
                   "%s_COUNT of position %0d reads %0d, the model latched %0d",
                   lane_error_name(
                       k
                   ),
                   p,
                   value,
                   from_model.count[p][k]
                   ));
      end
  endtask

  // One strobe, away from the model's lane frame decisions when it can be
  task strobe(input bit exact = 1);
    longint limit = env.cycle + 4000;
    if (exact)
      while (!model.strobe_safe()) begin
        env.wait_cycles(1);
        if (env.cycle > limit) env.fail("no quiet cycle for a one-second strobe in 4,000 cycles");
      end
    env.strobes_requested++;
    env.wait_cycles(2);
    while (alarms.latch_due >= 0) env.wait_cycles(1);
  endtask

  task strobe_and_check();
    strobe();
    env.wait_cycles(model.late_cycles + 8);
    check_counters();
  endtask

  // The rebuilt stream is checked again after the last alignment
  virtual task finish();
    wait_settled(4 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT);
    $display("%s", alarms.summary());
    $display("latched counters read back %0d times, %0d of them also against the model's latch",
             counter_checks, model_counter_checks);
    if (env.rx_sb.words_checked - rx_words_at_alignment < min_words_after_alignment)
      env.fail($sformatf(
               "%0d otu_rx words checked after the last alignment, the test needs %0d",
               env.rx_sb.words_checked - rx_words_at_alignment,
               min_words_after_alignment
               ));
    super.finish();
  endtask
endclass
