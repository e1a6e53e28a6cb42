// Formal harness for the service-slot sequencer of bdo_oh_extract in one build.

module bdo_formal_service
  import bdo_pkg::*;
#(
    parameter bdo_cfg_t CFG = BDO_CFG_DEFAULT
) (
    input logic          clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the asynchronous reset as their disable condition
    input logic          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input rx_word_t      rx_word,
    input rx_align_t     align,
    input fec_sideband_t fec_sideband,
    input logic          one_second
);

  localparam int unsigned SLOT_IDS = 13;
  localparam int unsigned WAIT_W = 7;
  localparam int unsigned CHANNEL_CYCLES = SLOT_CYCLES;

  typedef logic [SLOT_IDS-1:0] slot_mask_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // SLOT TABLES
  function automatic logic is_trail_slot(input int unsigned id);
    logic trail;
    case (id)
      32'(SLOT_SM), 32'(SLOT_PM): trail = 1'b1;
      32'(SLOT_TCM1): trail = CFG.tcm_levels >= 3'd1;
      32'(SLOT_TCM2): trail = CFG.tcm_levels >= 3'd2;
      32'(SLOT_TCM3): trail = CFG.tcm_levels >= 3'd3;
      32'(SLOT_TCM4): trail = CFG.tcm_levels >= 3'd4;
      32'(SLOT_TCM5): trail = CFG.tcm_levels >= 3'd5;
      32'(SLOT_TCM6): trail = CFG.tcm_levels >= 3'd6;
      default: trail = 1'b0;
    endcase
    return trail;
  endfunction

  function automatic logic is_present_slot(input int unsigned id);
    logic present;
    case (id)
      32'(SLOT_GCC0), 32'(SLOT_GCC12): present = CFG.gcc;
      32'(SLOT_FTFL): present = CFG.ftfl;
      32'(SLOT_APS): present = CFG.aps;
      32'(SLOT_PSI): present = 1'b1;
      default: present = is_trail_slot(id);
    endcase
    return present;
  endfunction

  // Row whose word 0 starts the group that holds the slot
  function automatic row_t slot_row(input int unsigned id);
    row_t row;
    case (id)
      32'(SLOT_SM), 32'(SLOT_GCC0): row = row_t'(0);
      32'(SLOT_TCM6), 32'(SLOT_TCM5), 32'(SLOT_TCM4), 32'(SLOT_FTFL): row = row_t'(1);
      32'(SLOT_TCM3), 32'(SLOT_TCM2), 32'(SLOT_TCM1), 32'(SLOT_PM): row = row_t'(2);
      default: row = row_t'(3);
    endcase
    return row;
  endfunction

  function automatic slot_mask_t trail_mask();
    slot_mask_t mask;
    for (int id = 0; id < SLOT_IDS; id++) begin
      mask[id] = is_trail_slot(id);
    end
    return mask;
  endfunction

  function automatic slot_mask_t present_mask();
    slot_mask_t mask;
    for (int id = 0; id < SLOT_IDS; id++) begin
      mask[id] = is_present_slot(id);
    end
    return mask;
  endfunction

  function automatic slot_mask_t group_mask(input row_t row);
    slot_mask_t mask;
    for (int id = 0; id < SLOT_IDS; id++) begin
      mask[id] = is_present_slot(id) && slot_row(id) == row;
    end
    return mask;
  endfunction

  function automatic int unsigned count_ones(input slot_mask_t mask);
    int unsigned ones;
    ones = 0;
    for (int id = 0; id < SLOT_IDS; id++) begin
      ones += int'(mask[id]);
    end
    return ones;
  endfunction

  function automatic slot_mask_t below(input int unsigned id);
    return slot_mask_t'((1 << id) - 1);
  endfunction

  localparam slot_mask_t TRAILS = trail_mask();
  localparam slot_mask_t PRESENT = present_mask();
  localparam slot_mask_t SM_BIT = slot_mask_t'(1) << SLOT_SM;
  localparam slot_mask_t PM_BIT = slot_mask_t'(1) << SLOT_PM;

  // SERVICE BOUNDS
  // Cycles from a row's capture to the start of a slot with overhead. A row-1 group can
  // wait for a latching pass of every trail launched just before the capture, and a later
  // group for one pass or tail slot. PM then also waits for the row-2 trails that a pass
  // or tail still owes.
  function automatic int unsigned slot_length(input int unsigned id, input logic overhead);
    int unsigned cycles;
    cycles = CHANNEL_CYCLES;
    if (TRAILS[id[3:0]]) begin
      cycles = overhead ? TRAIL_SLOT_CYCLES : PASS_SLOT_CYCLES;
    end
    return cycles;
  endfunction

  // Cycles of the slots with overhead in mask that run ahead of slot id
  function automatic int unsigned cycles_ahead(input slot_mask_t mask, input int unsigned id);
    int unsigned cycles;
    cycles = 0;
    for (int other = 0; other < SLOT_IDS; other++) begin
      if (mask[other] && other < int'(id)) begin
        cycles += slot_length(other, 1'b1);
      end
    end
    return cycles;
  endfunction

  function automatic int unsigned overhead_bound(input int unsigned id);
    row_t        row;
    int unsigned bound;
    row = slot_row(id);
    if (row == '0) begin
      bound = PASS_SLOT_CYCLES * count_ones(TRAILS);
    end else begin
      bound = 1 + PASS_SLOT_CYCLES;
    end
    bound += cycles_ahead(group_mask(row), id);
    if (id == int'(SLOT_PM)) begin
      bound += PASS_SLOT_CYCLES * count_ones(TRAILS & ~SM_BIT & ~group_mask(row_t'(2)));
    end
    return bound;
  endfunction

  // DESIGN UNDER TEST
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the slot start, id and the overhead and latch flags are observed here
  oh_row_t        oh_row;
  slot_t          slot;
  logic    [31:0] fec_corrected;
  logic    [31:0] fec_uncorrectable;
  logic           counters_latched;
  /* verilator lint_on UNUSEDSIGNAL */

  bdo_oh_extract #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rx_word          (rx_word),
      .align            (align),
      .fec_sideband     (fec_sideband),
      .one_second       (one_second),
      .oh_row           (oh_row),
      .slot             (slot),
      .fec_corrected    (fec_corrected),
      .fec_uncorrectable(fec_uncorrectable),
      .counters_latched (counters_latched)
  );

  // WORD ORDER
  fword_t last_fword;
  fword_t expected_fword;
  logic   oh_valid_q;
  logic   row_capture;
  row_t   capture_row;

  assign expected_fword = (last_fword == fword_t'(FRAME_WORDS - 1)) ? '0 : last_fword + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fword <= fword_t'(FRAME_WORDS - 1);
      oh_valid_q <= 1'b0;
    end else begin
      oh_valid_q <= rx_word.oh_valid;
      if (rx_word.valid) begin
        last_fword <= rx_word.fword;
      end
    end
  end

  always_comb begin
    row_capture = 1'b0;
    capture_row = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (rx_word.fword == fword_t'(row * ROW_WORDS)) begin
        row_capture = rx_word.valid && rx_word.oh_valid;
        capture_row = row_t'(row);
      end
    end
  end

  // SLOT HISTORY
  // Every row-1 group and every pass begins with SM. A latch opens with a latching SM
  // slot and ends with the latching PM slot.
  logic       trail_start;
  logic       sm_start;
  logic       plain_start;
  slot_mask_t started;  // trail slots started since the last SM slot
  slot_mask_t started_now;  // the same, with a start in this cycle
  slot_mask_t plain;  // trail slots started without overhead since the last SM slot
  slot_mask_t plain_now;  // the same, with a start in this cycle
  logic       latch_live;  // a latching SM slot started and the latching PM slot has not
  logic       latch_live_now;  // the same, with a start in this cycle

  assign trail_start = slot.start && TRAILS[slot.id];
  assign sm_start    = slot.start && slot.id == SLOT_SM;
  assign plain_start = slot.start && !slot.overhead;

  always_comb begin
    started_now = started;
    if (sm_start) begin
      started_now = SM_BIT;
    end else if (trail_start) begin
      started_now[slot.id] = 1'b1;
    end
  end

  always_comb begin
    plain_now = plain;
    if (sm_start) begin
      plain_now = slot.overhead ? '0 : SM_BIT;
    end else if (plain_start) begin
      plain_now[slot.id] = 1'b1;
    end
  end

  always_comb begin
    latch_live_now = latch_live;
    if (sm_start && slot.latch) begin
      latch_live_now = 1'b1;
    end else if (trail_start && slot.id == SLOT_PM && slot.latch) begin
      latch_live_now = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started    <= '0;
      plain      <= '0;
      latch_live <= 1'b0;
    end else begin
      started <= started_now;
      plain <= plain_now;
      latch_live <= latch_live_now;
    end
  end

  // CAPTURE HISTORY
  logic  restart;
  logic  capture_seen;
  row_t  capture_last_row;
  wait_t capture_cycles;  // cycles since the last capture, saturating
  wait_t capture_words;  // valid words since the last capture, saturating
  logic  capture_restarted;  // a candidate restart followed the last capture

  assign restart = rx_word.valid && rx_word.fword == '0 && expected_fword != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_seen      <= 1'b0;
      capture_last_row  <= '0;
      capture_cycles    <= '1;
      capture_words     <= '0;
      capture_restarted <= 1'b0;
    end else begin
      if (row_capture) begin
        capture_cycles <= wait_t'(1);
      end else if (capture_cycles != '1) begin
        capture_cycles <= capture_cycles + 1'b1;
      end

      if (row_capture) begin
        capture_seen      <= 1'b1;
        capture_last_row  <= capture_row;
        capture_words     <= '0;
        capture_restarted <= 1'b0;
      end else if (rx_word.valid) begin
        if (capture_words != '1) begin
          capture_words <= capture_words + 1'b1;
        end
        if (restart) begin
          capture_restarted <= 1'b1;
        end
      end
    end
  end

  // OPEN SERVICE
  // A captured row owes a start with overhead to each of its slots, whatever a pass or
  // tail has run. The debt is raised one cycle after the capture, when the sequencer has
  // taken it, and only a start with overhead pays it.
  logic                 capture_q;
  wait_t [SLOT_IDS-1:0] waiting;  // cycles since the capture, 0 when nothing is owed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= row_capture;
    end
  end

  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_wait
    if (is_present_slot(id)) begin : g_present
      localparam row_t ROW = slot_row(id);
      logic owed_now;

      assign owed_now = capture_q && capture_last_row == ROW;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting[id] <= '0;
        end else if (owed_now) begin
          waiting[id] <= wait_t'(2);
        end else if (slot.start && slot.overhead && slot.id == slot_id_e'(id)) begin
          waiting[id] <= '0;
        end else if (waiting[id] != '0 && waiting[id] != '1) begin
          waiting[id] <= waiting[id] + 1'b1;
        end
      end
    end else begin : g_absent
      assign waiting[id] = '0;
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Valid words count 0 to 407 and wrap. A candidate restarts the count at 0,
  // and a candidate frame never carries overhead. The receiver tags a word with
  // oh_valid exactly when align.oof is clear, and IF begins at a word 0.
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (rx_word.valid) begin
      assume (rx_word.fword == expected_fword || (rx_word.fword == '0 && !rx_word.oh_valid));
    end
    assume (rx_word.oh_valid == !align.oof);
    if (rst_n && rx_word.oh_valid && !oh_valid_q) begin
      assume (rx_word.valid && rx_word.fword == '0);
    end
  end
`endif

  // ASSERTIONS
  // Slots follow each other without overlap: a trail slot with overhead lasts
  // TRAIL_SLOT_CYCLES, one without PASS_SLOT_CYCLES, a channel slot SLOT_CYCLES.
  int unsigned since_start;  // cycles since the last start, saturating
  int unsigned last_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= TRAIL_SLOT_CYCLES;
      last_cycles <= CHANNEL_CYCLES;
    end else if (slot.start) begin
      since_start <= 1;
      last_cycles <= !TRAILS[slot.id] ? CHANNEL_CYCLES
          : slot.overhead ? TRAIL_SLOT_CYCLES : PASS_SLOT_CYCLES;
    end else if (since_start < TRAIL_SLOT_CYCLES) begin
      since_start <= since_start + 1;
    end
  end

  a_slot_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !slot.start || since_start >= last_cycles);
  a_slot_present :
  assert property (@(posedge clk) disable iff (!rst_n) !slot.start || PRESENT[slot.id]);
  a_plain_trails_only :
  assert property (@(posedge clk) disable iff (!rst_n) !plain_start || TRAILS[slot.id]);

  // A trail starts without overhead at most once between two SM slots. With overhead it
  // starts only to pay a capture of its row (a_overhead_current below), so at most once
  // per frame.
  a_trail_plain_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(plain_start && !sm_start) || !plain[slot.id]);

  // A slot without overhead only latches, every trail slot that starts while a latch is
  // open latches, SM opens a latch only when none is open, and PM closes it last
  a_plain_latches :
  assert property (@(posedge clk) disable iff (!rst_n) !plain_start || slot.latch);
  a_latch_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trail_start && !sm_start) || slot.latch == latch_live);
  a_latch_sm_opens :
  assert property (@(posedge clk) disable iff (!rst_n) !(sm_start && slot.latch) || !latch_live);
  a_latch_pm_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trail_start && slot.id == SLOT_PM && slot.latch) || (started | PM_BIT) == TRAILS);

  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_bound
    if (is_present_slot(id)) begin : g_present
      localparam row_t ROW = slot_row(id);
      localparam int unsigned OVERHEAD_BOUND = overhead_bound(id);

      // The next row's word 0 can arrive ROW_WORDS cycles after the capture
      if (OVERHEAD_BOUND >= ROW_WORDS) begin : g_late
        $error("slot %0d can start %0d cycles after its capture", id, OVERHEAD_BOUND);
      end

      // Every slot owed by a capture starts with overhead within its bound
      a_service_bound :
      assert property (@(posedge clk) disable iff (!rst_n) int'(waiting[id]) <= OVERHEAD_BOUND);

      // A slot with overhead starts while the row buffer holds its row
      a_overhead_current :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot.start && slot.overhead && slot.id == slot_id_e'(id)) || (waiting[id] != '0
          && capture_last_row == ROW && int'(capture_cycles) <= OVERHEAD_BOUND));

      // A pass or tail never runs a trail whose row is waiting for it
      a_no_plain_while_owed :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(plain_start && slot.id == slot_id_e'(id)) || waiting[id] == '0);
    end
  end

  // INDUCTION LEMMAS
  // These tie the open service to the sequencer's own state, so that the proof closes
  // by induction. They are checked in simulation like the properties above.
  localparam slot_mask_t ROW2_TRAILS = TRAILS & group_mask(row_t'(1));

  slot_mask_t  dut_group;
  slot_mask_t  dut_latched;
  slot_mask_t  dut_owed;
  slot_mask_t  launch_set;  // slots the pending group will run
  logic        dut_running;
  logic        dut_overhead;
  logic        dut_open;
  logic        dut_flush;
  int unsigned slot_left;  // cycles before the running slot ends, 0 in its last cycle
  int unsigned latch_wait;  // a row-1 group waits for the rest of an open latch
  int unsigned pm_wait;  // PM can wait for the row-2 trails a pass or tail still owes
  logic        frame_open;  // a latching frame launched by row 1 and not abandoned

  always_comb begin
    dut_group    = u_dut.group_q;
    dut_latched  = u_dut.latched_q;
    dut_owed     = u_dut.owed;
    dut_running  = u_dut.slot_active_q;
    dut_overhead = u_dut.slot_overhead_q;
    dut_open     = u_dut.latch_open_q;
    dut_flush    = u_dut.flush_on;
    launch_set   = group_mask(u_dut.group_row_q);
    slot_left    = 0;
    if (dut_running) begin
      slot_left = slot_length(int'(u_dut.slot_id_q), dut_overhead) - 1 - int'(u_dut.phase_q);
    end
    latch_wait = dut_open ? PASS_SLOT_CYCLES * count_ones(TRAILS & ~dut_latched) : 0;
    pm_wait = dut_open ? PASS_SLOT_CYCLES * count_ones(ROW2_TRAILS & ~dut_latched) : 0;
    frame_open = dut_open && !u_dut.abandon_q && oh_valid_q && !capture_restarted;
  end

  // Input history
  l_fword_range :
  assert property (@(posedge clk) disable iff (!rst_n) last_fword < fword_t'(FRAME_WORDS));
  l_capture_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_cycles == '1 || (capture_seen && capture_words < capture_cycles));
  l_capture_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(capture_seen && capture_words < wait_t'(ROW_WORDS)) || (capture_restarted ?
      last_fword < fword_t'(capture_words) :
      last_fword == fword_t'(capture_last_row) * fword_t'(ROW_WORDS) + fword_t'(capture_words)));
  l_restart_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(capture_restarted && oh_valid_q));
  l_capture_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      !capture_q || (capture_seen && capture_cycles == wait_t'(1)));
  l_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_seen || (!oh_valid_q && !u_dut.group_pending_q && !capture_q));

  // Slot timing
  l_start_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.slot_start_q || (dut_running && u_dut.phase_q == '0));
  l_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.slot_id_q < slot_id_e'(SLOT_IDS)
      && (!dut_running || (PRESENT[u_dut.slot_id_q] && (dut_overhead || TRAILS[u_dut.slot_id_q])
      && int'(u_dut.phase_q) < slot_length(
      int'(u_dut.slot_id_q), dut_overhead
  ) && (!TRAILS[u_dut.slot_id_q] || dut_latched[u_dut.slot_id_q]))));
  l_phase_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut_running && !u_dut.slot_start_q) || (since_start == int'(u_dut.phase_q)
      && last_cycles == slot_length(
      int'(u_dut.slot_id_q), dut_overhead
  )));
  l_idle_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) dut_running || since_start >= last_cycles);

  // Slot sets
  l_masks :
  assert property (@(posedge clk) disable iff (!rst_n) (dut_group & ~PRESENT) == '0
      && (dut_latched & ~TRAILS) == '0 && (started & ~TRAILS) == '0 && started_now == dut_latched
      && (plain & ~TRAILS) == '0);
  l_group_row :
  assert property (@(posedge clk) disable iff (!rst_n) dut_group == '0
      || (capture_seen && (dut_group & ~group_mask(
      capture_last_row
  )) == '0));
  l_group_whole :
  assert property (@(posedge clk) disable iff (!rst_n) (dut_group & TRAILS) == '0 || (group_mask(
      capture_last_row
  ) & TRAILS & ~dut_latched & ~dut_group) == '0);
  l_pending_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.group_pending_q
      || (dut_group == '0 && !(dut_running && dut_overhead) && capture_seen
      && u_dut.group_row_q == capture_last_row));
  l_pending_age :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.group_pending_q
      && (u_dut.group_row_q != '0 || !dut_open))
      || int'(capture_cycles) + slot_left <= PASS_SLOT_CYCLES);
  l_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut_running && dut_overhead) || (dut_group & below(
      int'(u_dut.slot_id_q) + 1
  )) == '0);
  l_flush_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(dut_running && !dut_overhead)
      || (dut_flush && (dut_owed & below(
      int'(u_dut.slot_id_q) + 1
  )) == '0 && (dut_group & ~PM_BIT) == '0));
  l_first_frame :
  assert property (@(posedge clk) disable iff (!rst_n) dut_latched[SLOT_SM]
      || (!dut_running && dut_group == '0 && !dut_open && plain == '0
      && (capture_seen ? capture_q && u_dut.group_pending_q && u_dut.group_row_q == '0 :
      !u_dut.group_pending_q)));

  // SM opens every frame and pass, so nothing has started after it and only GCC0 of its
  // own group can be waiting
  l_sm_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut_running && u_dut.slot_id_q == SLOT_SM) || (dut_latched == SM_BIT
      && (dut_group & ~(dut_overhead ? group_mask(
      row_t'(0)
  ) : '0)) == '0));

  // Trails run without overhead since the last SM slot
  l_plain_latched :
  assert property (@(posedge clk) disable iff (!rst_n) (plain_now & ~dut_latched) == '0);
  l_plain_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !dut_flush || (plain_now & dut_owed) == '0);

  // Latching
  l_pass_request :
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.pass_req_q
      || (!dut_open && u_dut.pending_q));
  l_row1_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_dut.group_pending_q && u_dut.group_row_q == '0)
      || (!u_dut.pass_req_q && int'(u_dut.idle_count_q) + 1 == int'(capture_cycles)));
  l_abandon_open :
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.abandon_q || dut_open);
  l_row1_abandons :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.group_pending_q
      && u_dut.group_row_q == '0 && dut_open) || u_dut.abandon_q);
  l_latch_live :
  assert property (@(posedge clk) disable iff (!rst_n) latch_live_now == (dut_open
      && !(dut_running && u_dut.slot_id_q == SLOT_PM && u_dut.slot_latch_q)));
  l_latch_pm :
  assert property (@(posedge clk) disable iff (!rst_n) !(dut_open && dut_latched[SLOT_PM])
      || (dut_running && u_dut.slot_id_q == SLOT_PM && u_dut.slot_latch_q
      && dut_latched == TRAILS));
  l_slot_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut_running && TRAILS[u_dut.slot_id_q]) || u_dut.slot_latch_q == dut_open);
  l_open_sm :
  assert property (@(posedge clk) disable iff (!rst_n) !dut_open || dut_latched[SLOT_SM]);
  l_frame_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_open || capture_words < wait_t'(ROW_WORDS));

  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_lemma
    if (is_present_slot(id)) begin : g_present
      localparam row_t ROW = slot_row(id);
      localparam int unsigned OVERHEAD_BOUND = overhead_bound(id);
      localparam logic TRAIL = is_trail_slot(id);

      logic pending_here;
      int unsigned hold_here;

      assign pending_here = u_dut.group_pending_q && u_dut.group_row_q == ROW && launch_set[id];
      assign hold_here = (id == int'(SLOT_PM)) ? pm_wait : 0;

      l_wait_capture :
      assert property (@(posedge clk) disable iff (!rst_n) waiting[id] == '0 || (capture_seen
          && capture_last_row == ROW && capture_cycles == waiting[id] && !capture_q));
      l_wait_source :
      assert property (@(posedge clk) disable iff (!rst_n) waiting[id] == '0
          || (u_dut.slot_start_q && dut_overhead && u_dut.slot_id_q == slot_id_e'(id))
          || pending_here || dut_group[id]);
      l_wait_owed :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(dut_group[id] || (pending_here && !capture_q)) || waiting[id] != '0);
      l_bound_pending :
      assert property (@(posedge clk) disable iff (!rst_n) !pending_here
          || int'(capture_cycles) + slot_left + 1 + cycles_ahead(
          launch_set, id
      ) + (ROW == '0 ? latch_wait : 0) + hold_here <= OVERHEAD_BOUND);
      l_bound_group :
      assert property (@(posedge clk) disable iff (!rst_n) !dut_group[id]
          || int'(capture_cycles) + slot_left + 1 + cycles_ahead(
          dut_group, id
      ) + hold_here <= OVERHEAD_BOUND);
      l_run_age :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(dut_running && dut_overhead && u_dut.slot_id_q == slot_id_e'(id))
          || (capture_seen && capture_last_row == ROW
          && int'(capture_cycles) <= OVERHEAD_BOUND + int'(u_dut.phase_q)));
      if (TRAIL && ROW != '0) begin : g_later_trail
        l_frame_rows :
        assert property (@(posedge clk) disable iff (!rst_n) !frame_open
            || (ROW < capture_last_row ? dut_latched[id] : ROW > capture_last_row ?
            !dut_latched[id] : dut_latched[id] || dut_group[id] || pending_here));
      end
    end
  end

  // REACHABILITY
  logic frame_pass;  // the last SM slot started a pass

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pass <= 1'b0;
    end else if (sm_start) begin
      frame_pass <= !slot.overhead;
    end
  end

  c_sm_served :
  cover property (@(posedge clk) disable iff (!rst_n) sm_start && slot.overhead);
  c_tail_slot :
  cover property (@(posedge clk) disable iff (!rst_n) plain_start && !sm_start && !frame_pass);

  // Pass and the row groups that meet it
  // A group slot of rows 2 to 4 with trails of the pass not yet started went ahead of it.
  // A trail that the pass already ran is served again with overhead, inside the latch
  // or after it.
  c_latching_pass :
  cover property (@(posedge clk) disable iff (!rst_n) sm_start && !slot.overhead && slot.latch);
  c_group_during_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot.start && slot.overhead && !sm_start && frame_pass && (started & TRAILS) != TRAILS);
  c_pm_in_latching_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot.start && slot.overhead && slot.id == SLOT_PM && frame_pass && slot.latch);
  // Without TCM levels only SM and PM remain, and neither can latch twice: PM closes the
  // latch and SM waits for it to close
  if (CFG.tcm_levels != 0) begin : g_relatch
    c_relatch :
    cover property (@(posedge clk) disable iff (!rst_n)
        trail_start && slot.overhead && slot.latch && plain[slot.id]);
  end
  c_served_after_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      trail_start && slot.overhead && !slot.latch && frame_pass && plain[slot.id]);

endmodule
