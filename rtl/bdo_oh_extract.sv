// Receive BIP-8, overhead row buffer, service-slot sequencer and FEC counters.

module bdo_oh_extract
  import bdo_pkg::*;
#(
    parameter bdo_cfg_t CFG = BDO_CFG_DEFAULT,
    parameter type fec_sideband_t = bdo_pkg::fec_sideband_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  rx_word_t             rx_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only OOF is read here, because IF and IM travel with each word as tags
    input  rx_align_t            align,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fec_sideband_t        fec_sideband,
    input  logic                 one_second,
    output oh_row_t              oh_row,
    output slot_t                slot,
    output logic          [31:0] fec_corrected,
    output logic          [31:0] fec_uncorrectable,
    output logic                 counters_latched
);

  // CONSTANTS
  localparam int unsigned SLOT_IDS = 13;
  localparam int unsigned IDLE_PASS_CYCLES = 1024;
  localparam int unsigned IDLE_W = $clog2(IDLE_PASS_CYCLES);
  localparam int unsigned FEC_W = 32;
  localparam int unsigned LANE_W = 8;

  typedef logic [SLOT_IDS-1:0] slot_mask_t;
  typedef logic [ROWS-1:0][SLOT_IDS-1:0] group_table_t;
  typedef logic [FEC_W-1:0] fec_count_t;
  typedef logic [$clog2(TRAIL_SLOT_CYCLES)-1:0] phase_t;

  typedef enum logic [1:0] {
    OPU_NONE = 2'd0,
    OPU_HEAD = 2'd1,  // word 0, lanes 14 to 39
    OPU_FULL = 2'd2,
    OPU_TAIL = 2'd3   // word 95, lanes 0 to 23
  } opu_span_e;

  // SLOT TABLES
  function automatic slot_mask_t present_slot_mask(input bdo_cfg_t cfg);
    slot_mask_t mask;
    mask             = '0;
    mask[SLOT_SM]    = 1'b1;
    mask[SLOT_GCC0]  = cfg.gcc;
    mask[SLOT_TCM6]  = cfg.tcm_levels >= 3'd6;
    mask[SLOT_TCM5]  = cfg.tcm_levels >= 3'd5;
    mask[SLOT_TCM4]  = cfg.tcm_levels >= 3'd4;
    mask[SLOT_FTFL]  = cfg.ftfl;
    mask[SLOT_TCM3]  = cfg.tcm_levels >= 3'd3;
    mask[SLOT_TCM2]  = cfg.tcm_levels >= 3'd2;
    mask[SLOT_TCM1]  = cfg.tcm_levels >= 3'd1;
    mask[SLOT_PM]    = 1'b1;
    mask[SLOT_PSI]   = 1'b1;
    mask[SLOT_APS]   = cfg.aps;
    mask[SLOT_GCC12] = cfg.gcc;
    return mask;
  endfunction

  function automatic slot_mask_t trail_slot_mask();
    slot_mask_t mask;
    mask            = '0;
    mask[SLOT_SM]   = 1'b1;
    mask[SLOT_TCM6] = 1'b1;
    mask[SLOT_TCM5] = 1'b1;
    mask[SLOT_TCM4] = 1'b1;
    mask[SLOT_TCM3] = 1'b1;
    mask[SLOT_TCM2] = 1'b1;
    mask[SLOT_TCM1] = 1'b1;
    mask[SLOT_PM]   = 1'b1;
    return mask;
  endfunction

  // Slot ids are numbered in group order, so each row owns one id range
  function automatic group_table_t group_slot_table(input slot_mask_t present);
    group_table_t table_out;
    int unsigned  first;
    int unsigned  last;
    for (int row = 0; row < ROWS; row++) begin
      case (row)
        0: begin
          first = int'(SLOT_SM);
          last  = int'(SLOT_GCC0);
        end
        1: begin
          first = int'(SLOT_TCM6);
          last  = int'(SLOT_FTFL);
        end
        2: begin
          first = int'(SLOT_TCM3);
          last  = int'(SLOT_PM);
        end
        default: begin
          first = int'(SLOT_PSI);
          last  = int'(SLOT_GCC12);
        end
      endcase
      for (int id = 0; id < SLOT_IDS; id++) begin
        table_out[row][id] = present[id] && id >= first && id <= last;
      end
    end
    return table_out;
  endfunction

  localparam slot_mask_t PRESENT_SLOTS = present_slot_mask(CFG);
  localparam slot_mask_t TRAIL_SLOTS = trail_slot_mask() & PRESENT_SLOTS;
  localparam group_table_t GROUP_SLOTS = group_slot_table(PRESENT_SLOTS);
  localparam slot_mask_t SM_SLOT = slot_mask_t'(1) << SLOT_SM;
  localparam slot_mask_t PM_SLOT = slot_mask_t'(1) << SLOT_PM;

  // SLOT LENGTHS AND DEADLINES
  function automatic int unsigned slot_cycles(input slot_id_e id, input logic overhead);
    if (!TRAIL_SLOTS[id]) return SLOT_CYCLES;
    return overhead ? TRAIL_SLOT_CYCLES : PASS_SLOT_CYCLES;
  endfunction

  function automatic phase_t last_phase(input slot_id_e id, input logic overhead);
    return phase_t'(slot_cycles(id, overhead) - 1);
  endfunction

  // Worst cycles from a row's capture to the start of one of its slots with overhead.
  // A row-1 group may wait for a whole latching pass, any other group for the pass or
  // tail slot already started, and PM also for the trails a latching pass still owes.
  function automatic int unsigned worst_start(input int unsigned id);
    int unsigned row;
    int unsigned start;
    row = 0;
    for (int r = 0; r < ROWS; r++) begin
      if (GROUP_SLOTS[r][id]) row = r;
    end
    start = (row == 0) ? PASS_SLOT_CYCLES * $countones(TRAIL_SLOTS) : 1 + PASS_SLOT_CYCLES;
    for (int j = 0; j < id; j++) begin
      if (GROUP_SLOTS[row][j]) start += slot_cycles(slot_id_e'(j), 1'b1);
    end
    if (id == int'(SLOT_PM)) begin
      start += PASS_SLOT_CYCLES * $countones(TRAIL_SLOTS & ~GROUP_SLOTS[row] & ~SM_SLOT);
    end
    return start;
  endfunction

  // A slot reads the row buffer in its first cycle (GCC in its first two), and the next
  // row's word 0 can overwrite the buffer ROW_WORDS cycles after the capture.
  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_deadline
    if (PRESENT_SLOTS[id] && worst_start(id) >= ROW_WORDS) begin : g_late
      $error("slot %0d can start %0d cycles after its capture", id, worst_start(id));
    end
  end

  // FRAME POSITION
  function automatic row_t row_of(input fword_t fword);
    if (fword >= fword_t'(3 * ROW_WORDS)) return row_t'(3);
    if (fword >= fword_t'(2 * ROW_WORDS)) return row_t'(2);
    if (fword >= fword_t'(ROW_WORDS)) return row_t'(1);
    return row_t'(0);
  endfunction

  function automatic wir_t word_in_row(input fword_t fword);
    fword_t offset;
    if (fword >= fword_t'(3 * ROW_WORDS)) offset = fword_t'(3 * ROW_WORDS);
    else if (fword >= fword_t'(2 * ROW_WORDS)) offset = fword_t'(2 * ROW_WORDS);
    else if (fword >= fword_t'(ROW_WORDS)) offset = fword_t'(ROW_WORDS);
    else offset = '0;
    return wir_t'(fword - offset);
  endfunction

  function automatic logic [LANE_W-1:0] lane_byte(input word_t data, input int unsigned lane);
    return data[WORD_BITS-1-LANE_W*lane-:LANE_W];
  endfunction

  row_t in_row;
  wir_t in_wir;
  logic in_frame_start;
  logic capture;
  logic row1_capture;

  assign in_row         = row_of(rx_word.fword);
  assign in_wir         = word_in_row(rx_word.fword);
  assign in_frame_start = rx_word.valid && rx_word.fword == '0;
  assign capture        = rx_word.valid && rx_word.oh_valid && in_wir == '0;
  assign row1_capture   = capture && in_row == '0;

  // BIP FOLD
  logic      [LANE_W-1:0] fold_head;  // lanes 0 to 13
  logic      [LANE_W-1:0] fold_mid;  // lanes 14 to 23
  logic      [LANE_W-1:0] fold_tail;  // lanes 24 to 39
  opu_span_e              in_span;

  always_comb begin
    fold_head = '0;
    fold_mid  = '0;
    fold_tail = '0;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      if (lane < OPU_FIRST_LANE) begin
        fold_head ^= lane_byte(rx_word.data, lane);
      end else if (lane <= OPU_LAST_LANE) begin
        fold_mid ^= lane_byte(rx_word.data, lane);
      end else begin
        fold_tail ^= lane_byte(rx_word.data, lane);
      end
    end
  end

  always_comb begin
    if (in_wir == '0) in_span = OPU_HEAD;
    else if (in_wir < wir_t'(OPU_LAST_WORD)) in_span = OPU_FULL;
    else if (in_wir == wir_t'(OPU_LAST_WORD)) in_span = OPU_TAIL;
    else in_span = OPU_NONE;
  end

  logic                   fold_valid_q;
  logic                   fold_frame_start_q;
  opu_span_e              fold_span_q;
  logic      [LANE_W-1:0] fold_head_q;
  logic      [LANE_W-1:0] fold_mid_q;
  logic      [LANE_W-1:0] fold_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_q       <= 1'b0;
      fold_frame_start_q <= 1'b0;
      fold_span_q        <= OPU_NONE;
    end else begin
      fold_valid_q <= rx_word.valid;
      if (rx_word.valid) begin
        fold_frame_start_q <= in_frame_start;
        fold_span_q        <= in_span;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_word.valid) begin
      fold_head_q <= fold_head;
      fold_mid_q  <= fold_mid;
      fold_tail_q <= fold_tail;
    end
  end

  // BIP ACCUMULATE
  logic [LANE_W-1:0] fold_opu;
  logic [LANE_W-1:0] bip_running_q;
  logic [LANE_W-1:0] bip_last_q;  // frame N-1
  logic [LANE_W-1:0] bip_before_q;  // frame N-2

  always_comb begin
    unique case (fold_span_q)
      OPU_HEAD: fold_opu = fold_mid_q ^ fold_tail_q;
      OPU_FULL: fold_opu = fold_head_q ^ fold_mid_q ^ fold_tail_q;
      OPU_TAIL: fold_opu = fold_head_q ^ fold_mid_q;
      default:  fold_opu = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_running_q <= '0;
      bip_last_q    <= '0;
      bip_before_q  <= '0;
    end else if (fold_valid_q) begin
      bip_running_q <= (fold_frame_start_q ? '0 : bip_running_q) ^ fold_opu;
      if (fold_frame_start_q) begin
        bip_last_q   <= bip_running_q;
        bip_before_q <= bip_last_q;
      end
    end
  end

  // A row-1 group can launch while its word 0 is still in the fold stage, before the
  // completed BIPs have moved on, so the value is taken one step early then.
  logic [LANE_W-1:0] bip_frame_n2;

  assign bip_frame_n2 = (fold_valid_q && fold_frame_start_q) ? bip_last_q : bip_before_q;

  // ROW BUFFER
  oh_row_t row_buffer_q;

  always_ff @(posedge clk) begin
    if (capture) begin
      for (int col = 0; col < OH_COLS; col++) begin
        row_buffer_q[col] <= lane_byte(rx_word.data, col);
      end
    end
  end

  assign oh_row = row_buffer_q;

  // ONE-SECOND PENDING AND IDLE TIMER
  logic              pending_q;
  logic [IDLE_W-1:0] idle_count_q;
  logic              idle_expired;
  logic              pass_due;
  logic              frame_take;
  logic              take;

  logic              latch_open_q;
  logic              latch_close;
  logic              latch_open_now;
  logic              abandon_q;
  logic              trigger;
  logic              pass_launch;

  // A pass exists only to latch, so the timer starts one only for a pending strobe
  assign idle_expired = idle_count_q == IDLE_W'(IDLE_PASS_CYCLES - 1);
  assign latch_open_now = latch_open_q && !latch_close;
  assign pass_due = idle_expired && pending_q && !row1_capture && !latch_open_now;
  assign frame_take = row1_capture && pending_q;
  assign take = frame_take || pass_launch;

  // An open latch is given up when the receiver restarts on a candidate or leaves
  // frame, when the next frame starts, or when the idle timer runs out first.
  assign trigger = (rx_word.valid && !rx_word.oh_valid) || align.oof || row1_capture
      || idle_expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      idle_count_q <= '0;
    end else begin
      pending_q <= one_second || (pending_q && !take);
      if (row1_capture || idle_expired) begin
        idle_count_q <= '0;
      end else begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  // GROUP AND PASS REQUESTS
  logic  group_pending_q;
  row_t  group_row_q;
  logic  group_accept_q;
  logic  group_latch_q;  // row 1 only
  logic  group_trigger_q;  // the frame was given up before its row-1 group ran
  mfas_t group_mfas_q;
  logic  pass_req_q;
  logic  group_launch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_pending_q <= 1'b0;
      group_row_q     <= '0;
      group_accept_q  <= 1'b0;
      group_latch_q   <= 1'b0;
      group_trigger_q <= 1'b0;
      group_mfas_q    <= '0;
      pass_req_q      <= 1'b0;
    end else begin
      if (capture) begin
        group_pending_q <= 1'b1;
        group_row_q     <= in_row;
        group_accept_q  <= rx_word.in_mframe;
        group_latch_q   <= frame_take;
        group_trigger_q <= 1'b0;
        group_mfas_q    <= rx_word.mfas;
      end else begin
        if (group_launch) begin
          group_pending_q <= 1'b0;
        end
        if (group_pending_q && trigger) begin
          group_trigger_q <= 1'b1;
        end
      end

      // A row-1 capture takes the strobe itself, so it cancels a queued pass
      if (pass_launch || row1_capture) begin
        pass_req_q <= 1'b0;
      end else if (pass_due) begin
        pass_req_q <= 1'b1;
      end
    end
  end

  // SEQUENCER
  logic             slot_active_q;
  logic             slot_start_q;
  phase_t           phase_q;
  slot_id_e         slot_id_q;
  logic             slot_overhead_q;
  logic             slot_latch_q;
  slot_mask_t       group_q;  // slots of the running group not started yet
  logic             run_accept_q;
  mfas_t            run_mfas_q;
  logic       [7:0] run_bip_q;
  slot_mask_t       latched_q;  // trail slots started since the latch opened

  logic             slot_last;
  logic             slot_free;
  logic             flush_on;
  slot_mask_t       owed;  // trail slots a pass or tail still has to run
  slot_mask_t       group_next;
  slot_mask_t       owed_next;
  logic             hold_pm;
  slot_mask_t       ready;
  slot_mask_t       pick;
  logic             frame_launch;
  logic             plain_launch;
  slot_mask_t       next_bit;
  slot_id_e         next_id;
  logic             next_overhead;
  logic             slot_go;

  assign slot_last = slot_active_q && phase_q == last_phase(slot_id_q, slot_overhead_q);
  assign slot_free = !slot_active_q || slot_last;
  assign flush_on = abandon_q && latch_open_q;
  assign owed = flush_on ? TRAIL_SLOTS & ~latched_q & ~group_q : '0;

  // A row-1 group starts a new frame, so it waits until an open latch has closed
  assign group_launch = slot_free && group_pending_q && group_q == '0
      && (group_row_q != '0 || !latch_open_now);
  assign pass_launch = slot_free && group_q == '0 && owed == '0 && !group_pending_q && pass_req_q
      && !row1_capture;
  assign frame_launch = group_launch && group_row_q == '0;

  // A group runs every slot of its row with overhead, ahead of the pass or tail slots that
  // have not started, and takes over the trails of its row that a pass or tail still owes.
  // PM closes a latch, so it waits for every other trail still owed.
  always_comb begin
    group_next = group_launch ? GROUP_SLOTS[group_row_q] : group_q;
    owed_next  = owed & ~group_next;
    hold_pm    = latch_open_now && (owed_next & ~PM_SLOT) != '0;
    ready      = group_next & ~(hold_pm ? PM_SLOT : '0);
    pick       = (ready != '0) ? ready : owed_next;
    if (pass_launch) begin
      pick = TRAIL_SLOTS;
    end
  end

  always_comb begin
    next_bit = '0;
    next_id  = SLOT_SM;
    for (int id = SLOT_IDS - 1; id >= 0; id--) begin
      if (pick[id]) begin
        next_bit = slot_mask_t'(1) << id;
        next_id  = slot_id_e'(id);
      end
    end
  end

  assign next_overhead = ready != '0;
  assign slot_go = slot_free && pick != '0;
  assign plain_launch = slot_go && !next_overhead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active_q   <= 1'b0;
      slot_start_q    <= 1'b0;
      phase_q         <= '0;
      slot_id_q       <= SLOT_SM;
      slot_overhead_q <= 1'b0;
      slot_latch_q    <= 1'b0;
      group_q         <= '0;
    end else begin
      slot_start_q <= slot_go;
      if (slot_go) begin
        slot_active_q   <= 1'b1;
        phase_q         <= '0;
        slot_id_q       <= next_id;
        slot_overhead_q <= next_overhead;
        slot_latch_q    <= frame_launch ? group_latch_q : latch_open_now || pass_launch;
      end else if (slot_last) begin
        slot_active_q <= 1'b0;
      end else if (slot_active_q) begin
        phase_q <= phase_q + 1'b1;
      end

      if (slot_free) begin
        group_q <= group_next & ~(next_overhead ? next_bit : '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_accept_q <= 1'b0;
      run_mfas_q   <= '0;
      run_bip_q    <= '0;
    end else if (group_launch) begin
      run_accept_q <= group_accept_q;
      run_mfas_q   <= group_mfas_q;
      run_bip_q    <= bip_frame_n2;
    end
  end

  // LATCH TRACKING
  // A latch opens with a latching row-1 group or a pass. A pass is a flush from its start.
  assign latch_close = slot_last && slot_id_q == SLOT_PM && slot_latch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latched_q    <= '0;
      latch_open_q <= 1'b0;
      abandon_q    <= 1'b0;
    end else begin
      if (frame_launch || pass_launch) begin
        latched_q <= next_bit & TRAIL_SLOTS;
      end else if (slot_go) begin
        latched_q <= latched_q | (next_bit & TRAIL_SLOTS);
      end

      if (frame_launch) begin
        latch_open_q <= group_latch_q;
        abandon_q    <= group_latch_q && (trigger || group_trigger_q);
      end else if (pass_launch) begin
        latch_open_q <= 1'b1;
        abandon_q    <= 1'b1;
      end else begin
        latch_open_q <= latch_open_now;
        abandon_q    <= latch_open_now && (abandon_q || trigger);
      end
    end
  end

  // counters_latched is a one-cycle pulse in the cycle after the last cycle of the PM
  // slot of a latching frame, tail or pass. PM is the last trail slot of every latch.
  logic counters_latched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_latched_q <= 1'b0;
    end else begin
      counters_latched_q <= latch_close;
    end
  end

  assign counters_latched = counters_latched_q;

  always_comb begin
    slot.start    = slot_start_q;
    slot.id       = slot_id_q;
    slot.overhead = slot_overhead_q;
    slot.accept   = run_accept_q && slot_overhead_q;
    slot.latch    = slot_latch_q;
    slot.mfas     = run_mfas_q;
    slot.bip      = run_bip_q;
  end

  // FEC COUNTERS
  function automatic fec_count_t saturating_add(input fec_count_t base, input fec_count_t add);
    logic [FEC_W:0] sum;
    sum = {1'b0, base} + {1'b0, add};
    return sum[FEC_W] ? '1 : sum[FEC_W-1:0];
  endfunction

  fec_count_t fec_add_corrected;
  fec_count_t fec_add_uncorrectable;
  fec_count_t fec_sum_corrected_q;
  fec_count_t fec_sum_uncorrectable_q;
  fec_count_t fec_latched_corrected_q;
  fec_count_t fec_latched_uncorrectable_q;

  assign fec_add_corrected = fec_sideband.valid ? fec_count_t'(fec_sideband.corrected) : '0;
  assign fec_add_uncorrectable = fec_count_t'(fec_sideband.valid && fec_sideband.uncorrectable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fec_sum_corrected_q         <= '0;
      fec_sum_uncorrectable_q     <= '0;
      fec_latched_corrected_q     <= '0;
      fec_latched_uncorrectable_q <= '0;
    end else if (take) begin
      fec_latched_corrected_q     <= fec_sum_corrected_q;
      fec_latched_uncorrectable_q <= fec_sum_uncorrectable_q;
      fec_sum_corrected_q         <= fec_add_corrected;
      fec_sum_uncorrectable_q     <= fec_add_uncorrectable;
    end else begin
      fec_sum_corrected_q     <= saturating_add(fec_sum_corrected_q, fec_add_corrected);
      fec_sum_uncorrectable_q <= saturating_add(fec_sum_uncorrectable_q, fec_add_uncorrectable);
    end
  end

  assign fec_corrected     = fec_latched_corrected_q;
  assign fec_uncorrectable = fec_latched_uncorrectable_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned SINCE_W = 7;
  localparam int unsigned CYCLES_W = 4;

  logic       [ SINCE_W-1:0] since_capture_q;  // saturates
  row_t                      capture_row_q;
  logic       [CYCLES_W-1:0] since_start_q;  // saturates at TRAIL_SLOT_CYCLES
  logic       [CYCLES_W-1:0] last_cycles_q;
  logic       [    ROWS-1:0] rows_seen_q;
  slot_mask_t                served_q;  // slots run with overhead since word 0
  slot_mask_t                plain_q;  // trail slots run without overhead since the last SM slot
  logic                      overhead_busy;
  logic                      pm_latch_slot;
  slot_t                     slot_fields;  // everything but the start pulse

  assign overhead_busy = group_pending_q || group_q != '0 || (slot_active_q && slot_overhead_q);
  assign pm_latch_slot = slot_active_q && slot_id_q == SLOT_PM && slot_latch_q;

  always_comb begin
    slot_fields       = slot;
    slot_fields.start = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_capture_q <= '1;
      capture_row_q   <= '0;
      since_start_q   <= CYCLES_W'(TRAIL_SLOT_CYCLES);
      last_cycles_q   <= CYCLES_W'(SLOT_CYCLES);
      rows_seen_q     <= '0;
      served_q        <= '0;
      plain_q         <= '0;
    end else begin
      if (capture) begin
        since_capture_q <= SINCE_W'(1);
        capture_row_q   <= in_row;
      end else if (since_capture_q != '1) begin
        since_capture_q <= since_capture_q + 1'b1;
      end

      if (slot_start_q) begin
        since_start_q <= CYCLES_W'(1);
        last_cycles_q <= CYCLES_W'(slot_cycles(slot_id_q, slot_overhead_q));
      end else if (since_start_q < CYCLES_W'(TRAIL_SLOT_CYCLES)) begin
        since_start_q <= since_start_q + 1'b1;
      end

      if (in_frame_start) begin
        rows_seen_q <= ROWS'(row1_capture);
      end else if (capture) begin
        rows_seen_q[in_row] <= 1'b1;
      end

      if (in_frame_start) begin
        served_q <= '0;
      end else if (slot_start_q && slot_overhead_q) begin
        served_q[slot_id_q] <= 1'b1;
      end

      if (slot_start_q && slot_id_q == SLOT_SM) begin
        plain_q <= slot_mask_t'(!slot_overhead_q) << SLOT_SM;
      end else if (slot_start_q && !slot_overhead_q) begin
        plain_q[slot_id_q] <= 1'b1;
      end
    end
  end

  // Row buffer
  a_row_buffer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) overhead_busy && !capture |=> $stable(
      row_buffer_q
  ));
  a_capture_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !overhead_busy);
  a_overhead_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start_q && slot_overhead_q |->
      GROUP_SLOTS[capture_row_q][slot_id_q]
      && int'(since_capture_q) <= worst_start(
      int'(slot_id_q)
  ));

  // Slot spacing and hold
  a_slot_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start_q |->
      since_start_q >= last_cycles_q);
  a_owed_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) slot_last && (group_q | owed) != '0 |=>
      slot_start_q);
  a_slot_hold :
  assert property (@(posedge clk) disable iff (!rst_n) slot_active_q && !slot_start_q |-> $stable(
      slot_fields
  ));
  a_slot_present :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start_q |-> PRESENT_SLOTS[slot_id_q]);
  a_no_overhead_trails_only :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start_q && !slot_overhead_q |->
      TRAIL_SLOTS[slot_id_q]);

  // Trail service: a trail starts once with overhead in a received frame and at most once
  // without overhead between two SM slots. Every present trail runs with overhead in a
  // frame whose four rows were all captured, counted from word 0 to word 0, whatever
  // passes or tails ran in it.
  a_trail_overhead_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start_q && slot_overhead_q && TRAIL_SLOTS[slot_id_q] |-> !served_q[slot_id_q]);
  a_trail_plain_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start_q && !slot_overhead_q && slot_id_q != SLOT_SM |-> !plain_q[slot_id_q]);
  a_trail_every_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_start && rows_seen_q == '1 |->
      (served_q & TRAIL_SLOTS) == TRAIL_SLOTS);

  // Latching: a pass needs a pending strobe, never starts a frame, and every slot without
  // overhead belongs to an open latch
  a_frame_launch_closed :
  assert property (@(posedge clk) disable iff (!rst_n) frame_launch |-> !latch_open_now);
  a_pass_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) pass_req_q |-> pending_q && !latch_open_q);
  a_pass_not_frame :
  assert property (@(posedge clk) disable iff (!rst_n) pass_launch |-> !group_launch);
  a_plain_flush :
  assert property (@(posedge clk) disable iff (!rst_n) plain_launch |-> pass_launch || flush_on);
  a_plain_latches :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start_q && !slot_overhead_q |->
      slot_latch_q);
  a_latch_complete :
  assert property (@(posedge clk) disable iff (!rst_n) latch_close |->
      (latched_q & TRAIL_SLOTS) == TRAIL_SLOTS);
  a_latched_after_pm :
  assert property (@(posedge clk) disable iff (!rst_n) counters_latched |-> $past(pm_latch_slot));

  // FEC accumulators only grow between latches
  a_fec_corrected_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !take |=> fec_sum_corrected_q >= $past(
      fec_sum_corrected_q
  ));
  a_fec_uncorrectable_grows :
  assert property (@(posedge clk) disable iff (!rst_n) !take |=> fec_sum_uncorrectable_q >= $past(
      fec_sum_uncorrectable_q
  ));
`endif

endmodule
