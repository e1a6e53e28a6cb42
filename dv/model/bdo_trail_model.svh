// Trail monitoring model: defects, TTI acceptance and counters of every trail.

// Defect bit numbers, the same order as trail_defects_t and DEFECT_STATUS
localparam int unsigned DEFECT_LTC = 0;
localparam int unsigned DEFECT_AIS = 1;
localparam int unsigned DEFECT_OCI = 2;
localparam int unsigned DEFECT_LCK = 3;
localparam int unsigned DEFECT_BIAE = 4;
localparam int unsigned DEFECT_IAE = 5;
localparam int unsigned DEFECT_BDI = 6;
localparam int unsigned DEFECT_TIM = 7;
localparam int unsigned DEFECT_BITS = 8;

localparam longint COUNTER_MAX = (64'd1 << CNT_W) - 1;
localparam int unsigned BDI_FRAMES = 5;
localparam int unsigned IAE_FRAMES = 5;
localparam int unsigned BIAE_FRAMES = 3;

function automatic string defect_name(input int unsigned bit_index);
  case (bit_index)
    DEFECT_LTC: return "dLTC";
    DEFECT_AIS: return "dAIS";
    DEFECT_OCI: return "dOCI";
    DEFECT_LCK: return "dLCK";
    DEFECT_BIAE: return "dBIAE";
    DEFECT_IAE: return "dIAE";
    DEFECT_BDI: return "dBDI";
    default: return "dTIM";
  endcase
endfunction

function automatic string trail_name(input int unsigned trail);
  if (trail == 0) return "SM";
  if (trail == 1) return "PM";
  return $sformatf("TCM%0d", trail - 1);
endfunction

typedef struct {
  int     trail;
  int     defect;
  bit     value;
  longint cycle;  // line word that carries the deciding row's word 0
} trail_edge_t;

// Counts of one trail slot per frame
class bdo_trail_frame;
  longint number;
  longint cycle;
  mfas_t  mfas;
  bit     overhead;
  bit     latch;
  bit     bip_valid;
  int     near_end[MAX_TRAILS];
  int     far_end[MAX_TRAILS];
endclass

typedef struct {
  longint cycle;
  longint near_end[MAX_TRAILS];
  longint far_end[MAX_TRAILS];
  bit     valid;
} trail_latch_t;

// Defect edges are stamped with the cycle in which the model sees word 0 of the
// trail's row, and the design must show the same edge in that frame:
//   dBDI, SM dIAE   frame of the fifth consecutive equal bit
//   dBIAE           frame of the third consecutive frame with or without 1011
//   STAT defects    frame in which the candidate reaches stat_persist
//   dTIM            frame of TTI index 63 that closes the multiframe
//   off mode        the level's first slot after the mode write clears all
class bdo_trail_model extends bdo_rx_model;

  // CONFIGURATION MIRROR
  logic [7:0]  expected_tti[MAX_TRAILS][TTI_BYTES];
  logic [2:0]  tim_mask[MAX_TRAILS];
  bit          tim_action[MAX_TRAILS];
  int unsigned tti_persist = 3;
  int unsigned stat_persist = 3;
  longint      guard_cycles = 160;  // largest defect delay allowed to the design

  // DEFECTS
  trail_defects_t raw[MAX_TRAILS];
  trail_edge_t    raw_edges[$];
  longint         last_raw_change;

  // persistence
  int          bdi_ones[MAX_TRAILS];
  int          bdi_zeros[MAX_TRAILS];
  int          iae_ones[MAX_TRAILS];
  int          iae_zeros[MAX_TRAILS];
  int          biae_ones[MAX_TRAILS];
  int          biae_zeros[MAX_TRAILS];
  logic [2:0]  accepted_stat[MAX_TRAILS];
  logic [2:0]  candidate_stat[MAX_TRAILS];
  int          candidate_count[MAX_TRAILS];

  // TTI
  logic [7:0]  accepted_bank[MAX_TRAILS][TTI_BYTES];
  logic [7:0]  received_bank[MAX_TRAILS][TTI_BYTES];
  bit          just_swapped[MAX_TRAILS];
  bit          tti_changed[MAX_TRAILS];
  bit          tti_differs[MAX_TRAILS];
  bit          received_mismatch[MAX_TRAILS];
  bit          accepted_mismatch[MAX_TRAILS];
  bit          tti_missing[MAX_TRAILS];
  int          stability[MAX_TRAILS];
  int          last_index[MAX_TRAILS];
  int          swaps[MAX_TRAILS];
  int          multiframes_closed[MAX_TRAILS];

  // Compare of the latest slot, kept so that a TIM_MASK write committed
  // before that slot read its row can still be applied to it
  bit          slot_compared[MAX_TRAILS];
  bit          slot_closed[MAX_TRAILS];
  logic [7:0]  slot_received[MAX_TRAILS];
  logic [7:0]  slot_accepted[MAX_TRAILS];
  logic [1:0]  slot_flags_before[MAX_TRAILS];  // {accepted, received} mismatch
  logic [1:0]  slot_flags_after[MAX_TRAILS];

  // STICKY BITS AND INTERRUPT SUMMARY
  // A raw defect sets its sticky bit on every change, in the trail's slot.
  logic [7:0]  sticky[MAX_TRAILS];
  logic [7:0]  defect_mask[MAX_TRAILS];
  logic [7:0]  slot_sets[MAX_TRAILS];  // sticky bits set by the trail's last slot

  // COUNTERS
  longint      near_accumulated[MAX_TRAILS];
  longint      far_accumulated[MAX_TRAILS];
  bit          accumulated_valid;
  int          latches_seen;
  trail_latch_t latches[$];
  bdo_trail_frame frame_log[$];
  bdo_trail_frame frame_now;
  longint      frame_number;

  function new(input bdo_cfg_t cfg);
    super.new(cfg);
    for (int t = 0; t < MAX_TRAILS; t++) begin
      for (int i = 0; i < TTI_BYTES; i++) begin
        expected_tti[t][i] = 8'h00;
        accepted_bank[t][i] = 8'h00;
        received_bank[t][i] = 8'h00;
      end
      tim_mask[t] = 3'b000;
      tim_action[t] = 1'b0;
      sticky[t] = '0;
      defect_mask[t] = '0;
      slot_sets[t] = '0;
      clear_trail(t);
      swaps[t] = 0;
      multiframes_closed[t] = 0;
    end
    last_raw_change = -1000;
    accumulated_valid = 1'b0;
    latches_seen = 0;
    frame_number = 0;
  endfunction

  // Reset values of every per-trail state, also held while the level is off
  function void clear_trail(input int t);
    raw[t] = '0;
    bdi_ones[t] = 0;
    bdi_zeros[t] = 0;
    iae_ones[t] = 0;
    iae_zeros[t] = 0;
    biae_ones[t] = 0;
    biae_zeros[t] = 0;
    accepted_stat[t] = STAT_NORMAL;
    candidate_stat[t] = STAT_NORMAL;
    candidate_count[t] = 0;
    just_swapped[t] = 1'b0;
    clear_tti_flags(t);
    stability[t] = 0;
    last_index[t] = -1;
    near_accumulated[t] = 0;
    far_accumulated[t] = 0;
  endfunction

  // State after a reset of the block: registers at their reset values, RAM
  // cleared, nothing accumulated
  function void reset_trails();
    for (int t = 0; t < MAX_TRAILS; t++) begin
      for (int i = 0; i < TTI_BYTES; i++) begin
        expected_tti[t][i] = 8'h00;
        accepted_bank[t][i] = 8'h00;
        received_bank[t][i] = 8'h00;
      end
      tim_mask[t] = 3'b000;
      tim_action[t] = 1'b0;
      sticky[t] = '0;
      defect_mask[t] = '0;
      slot_sets[t] = '0;
      trail_mode[t] = MODE_OFF;
      clear_trail(t);
    end
    raw_edges.delete();
    accumulated_valid = 1'b1;
  endfunction

  function void clear_tti_flags(input int t);
    tti_changed[t] = 1'b0;
    tti_differs[t] = 1'b0;
    received_mismatch[t] = 1'b0;
    accepted_mismatch[t] = 1'b0;
    tti_missing[t] = 1'b0;
  endfunction

  // CONSEQUENT ACTIONS
  function bit trail_signal_fail(input int t);
    bit fail = lof || lom || (raw[t].tim && tim_action[t]);
    if (t != TRAIL_SM) fail |= raw[t].ais || raw[t].lck || raw[t].oci;
    if (t >= 2) fail |= raw[t].ltc;
    return fail;
  endfunction

  virtual function bit ais_condition();
    bit ais = lof || lom;
    if (trail_mode[TRAIL_SM] == MODE_TERMINATE && tim_action[TRAIL_SM] && raw[TRAIL_SM].tim)
      ais = 1'b1;
    for (int t = 2; t < num_trails(cfg); t++)
      if (trail_mode[t] == MODE_TERMINATE && trail_signal_fail(t)) ais = 1'b1;
    return ais;
  endfunction

  virtual function bit signal_fail_condition();
    return ais_condition() ||
           (trail_mode[TRAIL_PM] == MODE_TERMINATE && trail_signal_fail(TRAIL_PM));
  endfunction

  function trail_defects_t correlated(input int t);
    trail_defects_t value = raw[t];
    bit own_server = value.ais || value.lck || value.oci || value.ltc;
    if (lof || lom) return '0;
    if (own_server || value.tim) begin
      value.bdi = 1'b0;
      value.biae = 1'b0;
      value.iae = 1'b0;
    end
    if (t != TRAIL_SM && own_server) value.tim = 1'b0;
    return value;
  endfunction

  // The client stage samples the removal at the frame start
  virtual function void frame_started();
    for (int level = 1; level <= int'(cfg.tcm_levels); level++)
      tcm_remove[level-1] = trail_mode[level+1] == MODE_TERMINATE;
  endfunction

  // LATCHES
  // The base model decides the latching frame or pass, and every latch it
  // records moves the accumulated counts into the latched set.
  function void sync_latches();
    while (latches_seen < count_latches.size()) begin
      trail_latch_t record;
      record.cycle = count_latches[latches_seen].cycle;
      record.valid = accumulated_valid;
      for (int t = 0; t < MAX_TRAILS; t++) begin
        record.near_end[t] = near_accumulated[t];
        record.far_end[t] = far_accumulated[t];
        near_accumulated[t] = 0;
        far_accumulated[t] = 0;
      end
      latches.push_back(record);
      accumulated_valid = 1'b1;
      latches_seen++;
    end
  endfunction

  // Sum of the frame counts of numbers first to last - 1
  function void frame_sums(input longint first, input longint last, output longint near_end[MAX_TRAILS],
                           output longint far_end[MAX_TRAILS], output bit complete);
    int found = 0;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      near_end[t] = 0;
      far_end[t] = 0;
    end
    foreach (frame_log[i]) begin
      if (frame_log[i].number >= first && frame_log[i].number < last) begin
        found++;
        for (int t = 0; t < MAX_TRAILS; t++) begin
          near_end[t] += frame_log[i].near_end[t];
          far_end[t] += frame_log[i].far_end[t];
        end
      end
    end
    complete = found == last - first;
  endfunction

  // ROWS
  virtual function void row_started(input int row, input lanes_t aligned);
    super.row_started(row, aligned);
    if (!current_open) return;
    // A pass that latched since the last row closes the period before this
    // row's slots, so the frame's counts are split at the pass
    sync_latches();
    if (row == 0) begin
      frame_number++;
      frame_now = new();
      frame_now.number = frame_number;
      frame_now.cycle = now;
      frame_now.mfas = current.mfas;
      frame_now.overhead = current.overhead;
      frame_now.latch = current.latch;
      frame_now.bip_valid = current.bip_valid;
      frame_log.push_back(frame_now);
      if (frame_log.size() > 4096) void'(frame_log.pop_front());
    end
    for (int t = 0; t < num_trails(cfg); t++) if (trail_row(t) == row) trail_slot(t, aligned);
  endfunction

  function void trail_slot(input int t, input lanes_t aligned);
    int unsigned    lane = trail_col(t) - 1;
    logic [7:0]     third = aligned[lane+2];
    logic [3:0]     bei = third[7:4];
    trail_defects_t next = raw[t];
    bit             fail_before = signal_fail_condition();
    bit             ais_before = ais_condition();

    slot_compared[t] = 1'b0;
    if (trail_mode[t] == MODE_OFF) begin
      trail_defects_t held = raw[t];
      clear_trail(t);
      raw[t] = held;
      next = '0;
    end else if (current.overhead) begin
      int near_end = current.near_end[t];
      int far_end = (bei <= 4'd8) ? int'(bei) : 0;
      frame_now.near_end[t] = near_end;
      frame_now.far_end[t] = far_end;
      if (!current.bip_valid) accumulated_valid = 1'b0;
      near_accumulated[t] = add_saturated(near_accumulated[t], near_end);
      far_accumulated[t] = add_saturated(far_accumulated[t], far_end);

      persist(third[3], BDI_FRAMES, bdi_ones[t], bdi_zeros[t], next.bdi);
      if (t == TRAIL_SM) persist(third[2], IAE_FRAMES, iae_ones[t], iae_zeros[t], next.iae);
      if (t != TRAIL_PM)
        persist(bei == BEI_BIAE, BIAE_FRAMES, biae_ones[t], biae_zeros[t], next.biae);
      if (t != TRAIL_SM) begin
        stat_frame(t, third[2:0]);
        next.lck = accepted_stat[t] == STAT_LCK;
        next.oci = accepted_stat[t] == STAT_OCI;
        next.ais = accepted_stat[t] == STAT_AIS;
        if (t >= 2) begin
          next.ltc = accepted_stat[t] == STAT_LTC;
          next.iae = accepted_stat[t] == STAT_IAE;
        end
      end
      tti_frame(t, aligned[lane], next.tim);
    end
    set_raw(t, next);

    // Consequent actions follow the trail defects after the design's delay,
    // so the client checks skip that window.
    if (signal_fail_condition() != fail_before || ais_condition() != ais_before) begin
      last_ais_change = now + guard_cycles;
      ais_previous = ais_condition();
    end
  endfunction

  function longint add_saturated(input longint value, input int amount);
    longint sum = value + longint'(amount);
    return sum > COUNTER_MAX ? COUNTER_MAX : sum;
  endfunction

  function void persist(input bit value, input int frames, inout int ones, inout int zeros,
                        inout logic defect);
    if (value) begin
      ones++;
      zeros = 0;
      if (ones >= frames) defect = 1'b1;
    end else begin
      zeros++;
      ones = 0;
      if (zeros >= frames) defect = 1'b0;
    end
  endfunction

  function void stat_frame(input int t, input logic [2:0] stat);
    if (stat == accepted_stat[t]) begin
      candidate_count[t] = 0;
      return;
    end
    if (candidate_count[t] > 0 && stat == candidate_stat[t]) candidate_count[t]++;
    else begin
      candidate_stat[t] = stat;
      candidate_count[t] = 1;
    end
    if (candidate_count[t] >= int'(stat_persist)) begin
      accepted_stat[t] = stat;
      candidate_count[t] = 0;
    end
  endfunction

  function bit compared(input int t, input int index);
    if (index < 16) return tim_mask[t][0];
    if (index < 32) return tim_mask[t][1];
    return tim_mask[t][2];
  endfunction

  // A byte that differs from the expected TTI in a field the mask selects
  function bit masked_mismatch(input int t, input int index, input logic [7:0] value);
    return compared(t, index) && value != expected_tti[t][index];
  endfunction

  function void tti_frame(input int t, input logic [7:0] received, inout logic tim);
    int index = int'(current.mfas) % TTI_BYTES;

    // A multiframe entered in the middle, or with a jump, is incomplete
    if (last_index[t] < 0 ? index != 0 : index != (last_index[t] + 1) % TTI_BYTES)
      tti_missing[t] = 1'b1;
    last_index[t] = index;

    slot_compared[t] = current.accept;
    slot_closed[t] = index == TTI_BYTES - 1;
    slot_received[t] = received;
    slot_accepted[t] = accepted_bank[t][index];
    slot_flags_before[t] = {accepted_mismatch[t], received_mismatch[t]};

    if (!current.accept) tti_missing[t] = 1'b1;
    else begin
      logic [7:0] previous = just_swapped[t] ? accepted_bank[t][index] : received_bank[t][index];
      if (received != previous) tti_changed[t] = 1'b1;
      if (received != accepted_bank[t][index]) tti_differs[t] = 1'b1;
      if (masked_mismatch(t, index, received)) received_mismatch[t] = 1'b1;
      if (masked_mismatch(t, index, accepted_bank[t][index])) accepted_mismatch[t] = 1'b1;
      received_bank[t][index] = received;
    end
    slot_flags_after[t] = {accepted_mismatch[t], received_mismatch[t]};

    if (index != TTI_BYTES - 1) return;
    multiframes_closed[t]++;
    if (tti_missing[t]) stability[t] = 0;
    else if (tti_changed[t]) stability[t] = 1;
    else if (stability[t] < 15) stability[t]++;
    if (stability[t] >= int'(tti_persist) && tti_differs[t]) begin
      for (int i = 0; i < TTI_BYTES; i++) begin
        logic [7:0] held = accepted_bank[t][i];
        accepted_bank[t][i] = received_bank[t][i];
        received_bank[t][i] = held;
      end
      just_swapped[t] = 1'b1;
      swaps[t]++;
      tim = received_mismatch[t];
    end else begin
      just_swapped[t] = 1'b0;
      tim = accepted_mismatch[t];
    end
    clear_tti_flags(t);
  endfunction

  // A TIM_MASK write that the design committed before the trail's latest slot
  // read its row. The model served that slot at the row's word 0, so the
  // slot's compare is made again with the new mask. Returns 0 when that slot
  // closed a multiframe whose outcome the new mask would have changed.
  function bit tim_mask_in_last_slot(input int t, input logic [2:0] value);
    int         index = last_index[t];
    logic [1:0] flags = slot_flags_before[t];
    tim_mask[t] = value;
    if (!slot_compared[t] || index < 0) return 1'b1;
    if (masked_mismatch(t, index, slot_received[t])) flags[0] = 1'b1;
    if (masked_mismatch(t, index, slot_accepted[t])) flags[1] = 1'b1;
    if (slot_closed[t]) return flags == slot_flags_after[t];
    received_mismatch[t] = flags[0];
    accepted_mismatch[t] = flags[1];
    return 1'b1;
  endfunction

  // INTERRUPT SUMMARY
  function bit summary(input int t);
    return (sticky[t] & defect_mask[t]) != '0;
  endfunction

  function logic [MAX_TRAILS-1:0] defect_summary();
    logic [MAX_TRAILS-1:0] value = '0;
    for (int t = 0; t < num_trails(cfg); t++) value[t] = summary(t);
    return value;
  endfunction

  function void clear_sticky(input int t, input logic [7:0] bits);
    sticky[t] &= ~bits;
  endfunction

  function void set_raw(input int t, input trail_defects_t next);
    slot_sets[t] = next ^ raw[t];
    sticky[t] |= slot_sets[t];
    for (int b = 0; b < DEFECT_BITS; b++) begin
      if (next[b] != raw[t][b]) begin
        raw_edges.push_back('{trail: t, defect: b, value: next[b], cycle: now});
        last_raw_change = now;
      end
    end
    raw[t] = next;
  endfunction

endclass
