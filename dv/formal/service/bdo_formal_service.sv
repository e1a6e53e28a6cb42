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
  // Cycles from a row's capture to a slot start. With overhead, a row-1 group can wait
  // for a latching pass of every trail launched just before the capture, and a later
  // group for one pass or tail slot. PM then also waits for the row-2 trails that a
  // latching pass still owes. A trail left to the tail of an abandoned frame waits for
  // the channel slots of its row and for the pass or tail slots of lower trails.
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

  function automatic int unsigned tail_bound(input int unsigned id);
    return 2 + PASS_SLOT_CYCLES * count_ones(TRAILS & below(id)) +
        CHANNEL_CYCLES * count_ones(group_mask(slot_row(id)) & ~TRAILS);
  endfunction

  function automatic int unsigned service_bound(input int unsigned id);
    if (is_trail_slot(id) && slot_row(id) != '0 && tail_bound(id) > overhead_bound(id)) begin
      return tail_bound(id);
    end
    return overhead_bound(id);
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
  // A frame runs from one SM slot to the next, because SM opens every row-1 group and
  // every pass
  logic       trail_start;
  logic       frame_start;
  slot_mask_t started;  // trail slots started in this frame
  slot_mask_t started_now;  // the same, with a start in this cycle
  logic       frame_latch;  // the SM slot of this frame latches

  assign trail_start = slot.start && TRAILS[slot.id];
  assign frame_start = slot.start && slot.id == SLOT_SM;

  always_comb begin
    started_now = started;
    if (frame_start) begin
      started_now = SM_BIT;
    end else if (trail_start) begin
      started_now[slot.id] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started     <= '0;
      frame_latch <= 1'b0;
    end else begin
      started <= started_now;
      if (frame_start) begin
        frame_latch <= slot.latch;
      end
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
  // A captured row owes a start to each of its slots, except to a trail already started
  // in this frame. Row 1 opens a new frame, so it owes both of its slots. The frame is
  // judged one cycle after the capture, when the sequencer decides it, so a pass
  // launched in the capture cycle counts.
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

      assign owed_now = capture_q && capture_last_row == ROW && (ROW == '0 || !is_trail_slot(
          id
      ) || !started_now[id]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting[id] <= '0;
        end else if (owed_now) begin
          waiting[id] <= wait_t'(2);
        end else if (slot.start && slot.id == slot_id_e'(id)) begin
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
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot.start && !slot.overhead) || TRAILS[slot.id]);

  // Each trail is started once per frame
  a_trail_once_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trail_start && !frame_start) || !started[slot.id]);

  // Every trail of a frame latches when its SM slot did, and PM latches last
  a_latch_one_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trail_start && !frame_start) || slot.latch == frame_latch);
  a_latch_pm_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trail_start && slot.id == SLOT_PM && slot.latch) || (started | PM_BIT) == TRAILS);

  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_bound
    if (is_present_slot(id)) begin : g_present
      localparam row_t ROW = slot_row(id);
      localparam int unsigned OVERHEAD_BOUND = overhead_bound(id);
      localparam int unsigned SERVICE_BOUND = service_bound(id);

      // The next row's word 0 can arrive ROW_WORDS cycles after the capture
      if (OVERHEAD_BOUND >= ROW_WORDS) begin : g_late
        $error("slot %0d can start %0d cycles after its capture", id, OVERHEAD_BOUND);
      end

      // Every slot owed by a capture starts within its bound
      a_service_bound :
      assert property (@(posedge clk) disable iff (!rst_n) int'(waiting[id]) <= SERVICE_BOUND);

      // A slot with overhead starts while the row buffer holds its row
      a_overhead_current :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot.start && slot.overhead && slot.id == slot_id_e'(id)) || (waiting[id] != '0
          && capture_last_row == ROW && int'(capture_cycles) <= OVERHEAD_BOUND));

      // A group takes over the trails of its row that a pass has not started, so only
      // the tail of an abandoned latching frame serves an owed trail without overhead
      a_group_ahead_of_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(slot.start && !slot.overhead && slot.id == slot_id_e'(id) && waiting[id] != '0)
          || slot.latch);
    end
  end

  // INDUCTION LEMMAS
  // These tie the open service to the sequencer's own state, so that the proof closes
  // by induction. They are checked in simulation like the properties above.
  localparam slot_mask_t ROW2_TRAILS = TRAILS & group_mask(row_t'(1));

  slot_mask_t  dut_group;
  slot_mask_t  dut_done;
  slot_mask_t  dut_owed;
  slot_mask_t  launch_set;  // slots the pending group will run
  logic        dut_running;
  logic        dut_overhead;
  int unsigned slot_left;  // cycles before the running slot ends, 0 in its last cycle
  int unsigned latch_wait;  // a row-1 group waits for the rest of an open latch
  int unsigned pm_wait;  // PM can wait for the row-2 trails a latching pass still owes
  logic        frame_latch_now;
  logic        frame_open;  // a latching frame launched by row 1 and not abandoned

  always_comb begin
    dut_group    = u_dut.group_q;
    dut_done     = u_dut.done_q;
    dut_owed     = u_dut.owed;
    dut_running  = u_dut.slot_active_q;
    dut_overhead = u_dut.slot_overhead_q;
    launch_set   = group_mask(u_dut.group_row_q);
    if (u_dut.group_row_q != '0) begin
      launch_set = launch_set & ~dut_done;
      if (u_dut.group_skip_q) begin
        launch_set = launch_set & ~TRAILS;
      end
    end
    slot_left = 0;
    if (dut_running) begin
      slot_left = slot_length(int'(u_dut.slot_id_q), dut_overhead) - 1 - int'(u_dut.phase_q);
    end
    latch_wait = u_dut.latch_open_q ? PASS_SLOT_CYCLES * count_ones(TRAILS & ~dut_done) : 0;
    pm_wait = PASS_SLOT_CYCLES * count_ones(ROW2_TRAILS & ~dut_done);
    frame_latch_now = frame_start ? slot.latch : frame_latch;
    frame_open = u_dut.latch_open_q && !u_dut.pass_q && !u_dut.abandon_q && oh_valid_q
        && !capture_restarted;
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
  ) && (!TRAILS[u_dut.slot_id_q] || dut_done[u_dut.slot_id_q]))));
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
      && (dut_done & ~TRAILS) == '0 && (dut_group & dut_done) == '0
      && (started & ~TRAILS) == '0 && started_now == dut_done);
  l_group_row :
  assert property (@(posedge clk) disable iff (!rst_n) dut_group == '0
      || (capture_seen && (dut_group & ~group_mask(
      capture_last_row
  )) == '0));
  l_group_whole :
  assert property (@(posedge clk) disable iff (!rst_n) (dut_group & TRAILS) == '0
      || (!u_dut.group_skip_q && (group_mask(
      capture_last_row
  ) & TRAILS & ~dut_done & ~dut_group) == '0));
  l_pending_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.group_pending_q
      || (dut_group == '0 && !(dut_running && dut_overhead) && capture_seen
      && u_dut.group_row_q == capture_last_row));
  l_pending_age :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.group_pending_q
      && (u_dut.group_row_q != '0 || !u_dut.latch_open_q))
      || int'(capture_cycles) + slot_left <= PASS_SLOT_CYCLES);
  l_skip_later_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_dut.group_skip_q || u_dut.group_row_q != '0);
  l_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut_running && dut_overhead) || (dut_group & below(
      int'(u_dut.slot_id_q) + 1
  )) == '0);
  l_flush_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(dut_running && !dut_overhead)
      || (u_dut.flush_on && (dut_owed & below(
      int'(u_dut.slot_id_q) + 1
  )) == '0 && (dut_group & ~PM_BIT) == '0));
  l_first_frame :
  assert property (@(posedge clk) disable iff (!rst_n) dut_done[SLOT_SM]
      || (!dut_running && dut_group == '0 && !u_dut.latch_open_q && !u_dut.pass_q
      && (capture_seen ? capture_q && u_dut.group_pending_q && u_dut.group_row_q == '0 :
      !u_dut.group_pending_q)));

  // Latching
  l_pass_request :
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.pass_req_q || !u_dut.latch_open_q);
  l_row1_timer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_dut.group_pending_q && u_dut.group_row_q == '0)
      || (!u_dut.pass_req_q && int'(u_dut.idle_count_q) + 1 == int'(capture_cycles)));
  l_abandon_open :
  assert property (@(posedge clk) disable iff (!rst_n) !u_dut.abandon_q || u_dut.latch_open_q);
  l_row1_abandons :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.group_pending_q
      && u_dut.group_row_q == '0 && u_dut.latch_open_q) || u_dut.abandon_q);
  l_latch_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_dut.latch_open_q || frame_latch_now) && (!frame_latch_now || u_dut.latch_open_q
      || dut_done == TRAILS));
  l_latch_pm :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_dut.latch_open_q && dut_done[SLOT_PM])
      || (dut_running && u_dut.slot_id_q == SLOT_PM && u_dut.slot_latch_q && dut_done == TRAILS));
  l_slot_latch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut_running && TRAILS[u_dut.slot_id_q]) || u_dut.slot_latch_q == frame_latch_now);
  l_frame_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !frame_open || (!u_dut.group_skip_q && capture_words < wait_t'(ROW_WORDS)));

  for (genvar id = 0; id < SLOT_IDS; id++) begin : g_lemma
    if (is_present_slot(id)) begin : g_present
      localparam row_t ROW = slot_row(id);
      localparam int unsigned OVERHEAD_BOUND = overhead_bound(id);
      localparam int unsigned SERVICE_BOUND = service_bound(id);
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
          || (u_dut.slot_start_q && u_dut.slot_id_q == slot_id_e'(id)) || pending_here
          || dut_group[id] || (TRAIL && dut_owed[id] && u_dut.group_skip_q
          && u_dut.group_row_q == ROW && u_dut.latch_open_q && u_dut.abandon_q));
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
        l_bound_tail :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(dut_owed[id] && u_dut.group_skip_q && u_dut.group_row_q == ROW
            && (waiting[id] != '0 || capture_q)) || int'(capture_cycles) + slot_left + 1
            + cycles_ahead(
            u_dut.group_pending_q ? launch_set : dut_group, SLOT_IDS
        ) + PASS_SLOT_CYCLES * count_ones(
            dut_owed & below(id)
        ) <= SERVICE_BOUND);
        l_frame_rows :
        assert property (@(posedge clk) disable iff (!rst_n) !frame_open
            || (ROW < capture_last_row ? dut_done[id] : ROW > capture_last_row ? !dut_done[id]
            : dut_done[id] || dut_group[id] || pending_here));
      end
    end
  end

  // REACHABILITY
  logic frame_pass;  // the SM slot of this frame started a pass

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_pass <= 1'b0;
    end else if (frame_start) begin
      frame_pass <= !slot.overhead;
    end
  end

  c_sm_served :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && slot.overhead);
  c_tail_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      trail_start && !frame_start && !slot.overhead && frame_latch && !frame_pass);

  // Pass and the row groups that meet it
  // A group slot of rows 2 to 4 in a pass frame with trails not yet started went
  // ahead of the pass.
  c_latching_pass :
  cover property (@(posedge clk) disable iff (!rst_n) frame_start && !slot.overhead && slot.latch);
  c_group_during_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot.start && slot.overhead && !frame_start && frame_pass && (started & TRAILS) != TRAILS);
  c_pm_in_latching_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot.start && slot.overhead && slot.id == SLOT_PM && frame_pass && slot.latch);

endmodule
