// ENVIRONMENT AND SCOREBOARD

class bdo_env;

  virtual bdo_tb_if vif;
  bdo_cfg_t         cfg;
  bdo_rx_model      model;
  bdo_far_end       far_end;
  bdo_gap_pattern   gap;
  bdo_apb_master    apb;
  bdo_client_mapper mapper;

  longint           cycle;
  longint           accept_from               = 64'h1 << 40;  // first cycle whose line word counts
  longint           reset_start               = -1;

  // Stimulus knobs
  bit               fec_enable;
  int unsigned      fec_percent               = 20;
  int               strobes_requested;
  int unsigned      tx_slot_percent           = 87;
  bit               tx_slots_enable;
  bit               tx_slots_allowed          = 1;
  longint           tx_slot_delay             = 0;  // cycles after reset before the first slot
  longint           client_latency            = CLIENT_LATENCY_TB;
  bit               drive_latency_probe       = 1;  // clear where the transmit mapper drives it
  bdo_ctrl_t        ctrl;
  logic       [2:0] tim_mask                  [MAX_TRAILS];  // {operator, DAPI, SAPI}
  logic       [2:0] tim_mask_written          [MAX_TRAILS];

  // Checks
  bit               bypass                    = 0;  // the test drives and checks the ports itself
  bit               check_slots               = 1;
  bit               verbose                   = 0;
  bit               check_stopped_signal_fail = 0;
  longint           early_cycles              = 8;
  longint           late_cycles               = 64;
  int               rx_latency                = -1;
  localparam longint NO_DELAY = -1000;
  longint edge_delay = NO_DELAY;
  int rx_latencies_seen[int];
  longint words_checked;
  longint data_words_checked;
  longint ais_words_checked;
  longint slots_checked;
  longint fec_latches_checked;
  int edges_seen[4];
  edge_t pending_edges[4][$];
  rx_align_t dut_align;
  client_word_t pending_words[$];
  bdo_frame_record pending_frames[$];
  fec_latch_t pending_fec[$];
  fec_latch_t fec_history[$];  // every FEC latch since reset, for the tests
  longint response_due[$];
  word_t response_data[$];
  bit first_request_pending;
  bit slots_from_reset;  // slots start in the first cycle after reset
  longint requests_seen;
  longint last_stopped_check;

  function new(input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    this.vif = vif;
    this.cfg = cfg;
    model = new(cfg);
    far_end = new();
    gap = new();
    apb = new(vif);
    mapper = new();
    ctrl = default_ctrl();
    foreach (tim_mask[t]) begin
      tim_mask[t] = 3'b000;
      tim_mask_written[t] = 3'b000;
    end
  endfunction

  function void fail(input string message);
    $display("FAIL at cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endfunction

  // CONFIGURATION
  function bdo_ctrl_t default_ctrl();
    bdo_ctrl_t value = '0;
    value.persist.lof_frames   = 12'(LOF_FRAMES_3MS);
    value.persist.lom_frames   = 12'(LOF_FRAMES_3MS);
    value.persist.tti_persist  = 4'd3;
    value.persist.stat_persist = 4'd3;
    value.persist.pt_persist   = 4'd3;
    value.persist.aps_persist  = 4'd3;
    value.persist.ftfl_persist = 4'd3;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      value.trail[t].mode = MODE_OFF;
      value.trail[t].tx_stat = STAT_NORMAL;
    end
    value.chan.expected_pt = EXPECTED_PT_RESET;
    value.tx.client_latency = 4'(CLIENT_LATENCY_TB);
    value.tx.maint = MAINT_NONE;
    return value;
  endfunction

  // Short integration counts are programmed after every reset
  task set_integration(input int unsigned lof_frames, input int unsigned lom_frames);
    model.lof_frames = lof_frames;
    model.lom_frames = lom_frames;
    ctrl.persist.lof_frames = 12'(lof_frames);
    ctrl.persist.lom_frames = 12'(lom_frames);
    apply_ctrl();
  endtask

  task apply_ctrl();
    for (int t = 0; t < MAX_TRAILS; t++) model.trail_mode[t] = ctrl.trail[t].mode;

    // The slots pause around a latency change, so that the new value is
    // taken at the write with no word in flight and none is dropped
    if (tx_slots_enable && client_latency != ctrl.tx.client_latency) begin
      tx_slots_enable = 0;
      wait_cycles(64);
    end
    program_registers();
    client_latency = ctrl.tx.client_latency;
    if (drive_latency_probe) vif.client_latency = 4'(client_latency);
    wait_cycles(2);
    tx_slots_enable = 1;
  endtask

  task program_registers();
    apb.write(REG_ALIGN_CTRL, {4'h0, ctrl.persist.lom_frames, 4'h0, ctrl.persist.lof_frames});
    apb.write(REG_PERSIST_CTRL, {
              20'h0, ctrl.persist.pt_persist, ctrl.persist.stat_persist, ctrl.persist.tti_persist});
    apb.write(
        REG_TX_CTRL, {
        19'h0, ctrl.tx.sm_iae, 3'h0, ctrl.tx.fec_pass, 2'h0, ctrl.tx.maint, ctrl.tx.client_latency
        });
    apb.write(REG_PT_CTRL, {24'h0, ctrl.chan.expected_pt});
    for (int t = 0; t < num_trails(cfg); t++) begin
      apb.write(REG_TRAIL_CTRL + reg_addr_t'(4 * t), trail_ctrl_word(t));
      if (tim_mask[t] != tim_mask_written[t]) write_tim_mask(t);
    end
  endtask

  function logic [31:0] trail_ctrl_word(input int t);
    return {17'h0, ctrl.trail[t].tx_stat, 3'h0, ctrl.trail[t].tim_action, 6'h0, ctrl.trail[t].mode};
  endfunction

  task write_tim_mask(input int t);
    apb.write(REG_TIM_MASK + reg_addr_t'(4 * t), {29'h0, tim_mask[t]});
    tim_mask_written[t] = tim_mask[t];
  endtask

  // RESET
  // The two synchronizer cycles after release still ignore the line.
  task reset(input longint low_cycles);
    vif.rst_n   = 1'b0;
    reset_start = cycle;
    accept_from = cycle + low_cycles + 2;
    clear_for_reset();
    repeat (low_cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  function void clear_for_reset();
    model.reset();
    dut_align = '{oof: 1'b1, lof: 1'b0, oom: 1'b1, lom: 1'b0};
    for (int s = 0; s < 4; s++) pending_edges[s].delete();
    pending_words.delete();
    pending_frames.delete();
    pending_fec.delete();
    fec_history.delete();
    response_due.delete();
    response_data.delete();
    foreach (tim_mask_written[t]) tim_mask_written[t] = 3'b000;
    tx_slots_enable = slots_from_reset;
    client_latency = CLIENT_LATENCY_RESET;
    if (drive_latency_probe) vif.client_latency = 4'(client_latency);
    first_request_pending = 1;
  endfunction

  // MAIN LOOP
  task start();
    vif.line_rx = '0;
    vif.fec_sideband = '0;
    vif.client_tx_rsp = '0;
    vif.line_tx_slot = 1'b0;
    vif.gcc_rx_ready = '1;
    vif.gcc_tx = '0;
    vif.one_second = 1'b0;
    apb.idle();
    fork
      forever begin
        @(posedge vif.clk);
        cycle++;
      end
      forever begin
        @(negedge vif.clk);
        check_outputs();
        drive_inputs();

        // client_tx_req follows line_tx_slot in the same cycle, so it is
        // sampled after the drivers have run
        #0.5ns;
        sample_requests();
      end
    join_none
  endtask

  // Waits whole cycles, ending at a negedge after the drivers have run
  task wait_cycles(input longint count);
    repeat (count) @(negedge vif.clk);
    #0;
  endtask

  task wait_frames(input int count);
    wait_cycles(longint'(count) * FRAME_CYCLES);
  endtask

  // DRIVERS
  function void drive_inputs();
    bit    valid;
    word_t word;
    bit    accepted = cycle >= accept_from;
    if (bypass) return;

    // Line
    valid = gap.next();
    word = (valid && accepted) ? far_end.next_word() : word_t'({10{$urandom}});
    vif.line_rx.valid = valid;
    vif.line_rx.data = word;

    // FEC sideband, kept clear of frame starts
    vif.fec_sideband = '0;
    if (accepted && fec_enable && !model.oof && model.fword >= 60 && model.fword <= 380 &&
        $urandom_range(
            99
        ) < fec_percent) begin
      vif.fec_sideband.valid = 1'b1;
      vif.fec_sideband.corrected = FEC_CORR_W'($urandom);
      vif.fec_sideband.uncorrectable = $urandom_range(3) == 0;
      model.fec_event(vif.fec_sideband.corrected, vif.fec_sideband.uncorrectable);
    end

    // One-second strobe in the middle of a frame
    vif.one_second = 1'b0;
    if (accepted && strobes_requested > 0 &&
        (model.oof || (model.fword >= 150 && model.fword <= 300))) begin
      strobes_requested--;
      vif.one_second = 1'b1;
      model.strobe();
    end

    // Transmit slots and the client mapper
    vif.line_tx_slot = accepted && tx_slots_enable && tx_slots_allowed &&
                       cycle >= accept_from + tx_slot_delay && $urandom_range(99) < tx_slot_percent;
    vif.client_tx_rsp = '0;
    if (response_due.size() > 0 && response_due[0] == cycle) begin
      void'(response_due.pop_front());
      vif.client_tx_rsp.valid = 1'b1;
      vif.client_tx_rsp.data  = response_data.pop_front();
    end

    if (accepted) model.step(cycle, valid, word);
  endfunction

  // CHECKS
  function void check_outputs();
    if (bypass) return;
    if (cycle < accept_from) begin
      check_quiet_in_reset();
      return;
    end
    if (cycle == accept_from) check_align_reset_values();


    while (model.edges.size() > 0) begin
      edge_t item = model.edges.pop_front();
      if (verbose)
        $display("cycle %0d: model %s -> %0d", item.cycle, align_sig_name(item.sig), item.value);
      pending_edges[item.sig].push_back(item);
    end
    while (model.client_words.size() > 0) pending_words.push_back(model.client_words.pop_front());
    while (model.frames.size() > 0) pending_frames.push_back(model.frames.pop_front());
    while (model.fec_latches.size() > 0) begin
      fec_history.push_back(model.fec_latches[0]);
      pending_fec.push_back(model.fec_latches.pop_front());
    end

    check_align();
    check_client();
    if (check_slots) check_sm_slot();
    check_fec();
    if (check_stopped_signal_fail) check_signal_fail_level();
  endfunction

  function void sample_requests();
    if (bypass || cycle < accept_from) return;
    if (vif.client_tx_req.valid) begin
      if (first_request_pending) begin
        first_request_pending = 0;
        if (!vif.client_tx_req.sof || vif.client_tx_req.row != '0 || vif.client_tx_req.word != '0
            || vif.client_tx_req.mfas != '0)
          fail($sformatf(
               "first request after reset is sof %0d row %0d word %0d MFAS %0d",
               vif.client_tx_req.sof,
               vif.client_tx_req.row,
               vif.client_tx_req.word,
               vif.client_tx_req.mfas
               ));
      end
      requests_seen++;
      if (client_latency == 0) begin
        vif.client_tx_rsp.valid = 1'b1;
        vif.client_tx_rsp.data  = mapper.answer(vif.client_tx_req);
      end else begin
        response_due.push_back(cycle + client_latency);
        response_data.push_back(mapper.answer(vif.client_tx_req));
      end
    end
    if (vif.client_tx_req.valid !== vif.line_tx_slot)
      fail("client_tx_req.valid differs from line_tx_slot in the same cycle");
  endfunction

  function void check_quiet_in_reset();
    if (cycle <= reset_start) return;
    if (vif.client_rx.valid) fail("client_rx valid during reset");
    if (vif.line_tx.valid) fail("line_tx valid during reset");
    if (vif.client_tx_req.valid) fail("client_tx_req issued during reset");
    if (vif.apb_rsp.pready) fail("PREADY high during reset");
    if (vif.gcc_tx_ready != '0) fail("gcc_tx_ready high during reset");
    for (int i = 0; i < GCC_CHANNELS; i++)
    if (vif.gcc_rx[i].valid) fail("gcc_rx valid during reset");
  endfunction

  function void check_align_reset_values();
    if (vif.align != dut_align)
      fail($sformatf("alignment state after reset is %b, expected OOF and OOM only", vif.align));
  endfunction

  function bit align_bit(input rx_align_t value, input int sig);
    case (sig)
      SIG_OOF: return value.oof;
      SIG_LOF: return value.lof;
      SIG_OOM: return value.oom;
      default: return value.lom;
    endcase
  endfunction

  function void check_align();
    for (int sig = 0; sig < 4; sig++) begin
      bit now_value = align_bit(vif.align, sig);
      if (now_value !== align_bit(dut_align, sig)) begin
        edge_t expected;
        if (verbose) $display("cycle %0d: DUT %s -> %0d", cycle, align_sig_name(sig), now_value);
        if (pending_edges[sig].size() == 0)
          fail($sformatf("%s went to %0d with no edge in the model", align_sig_name(sig), now_value
               ));
        expected = pending_edges[sig].pop_front();
        if (expected.value != now_value)
          fail($sformatf(
               "%s went to %0d, model expects %0d", align_sig_name(sig), now_value, expected.value
               ));
        if (cycle < expected.cycle - early_cycles || cycle > expected.cycle + late_cycles)
          fail($sformatf(
               "%s edge to %0d at cycle %0d, model frame edge at cycle %0d",
               align_sig_name(
                   sig
               ),
               now_value,
               cycle,
               expected.cycle
               ));

        // Every defect edge keeps the delay of the first one
        if (edge_delay == NO_DELAY) edge_delay = cycle - expected.cycle;
        else if (cycle - expected.cycle != edge_delay)
          fail($sformatf(
               "%s edge to %0d is %0d cycles after the model's, earlier edges %0d",
               align_sig_name(
                   sig
               ),
               now_value,
               cycle - expected.cycle,
               edge_delay
               ));
        edges_seen[sig]++;
      end
      if (pending_edges[sig].size() > 0 && cycle > pending_edges[sig][0].cycle + late_cycles)
        fail($sformatf(
             "%s edge to %0d expected at cycle %0d did not occur",
             align_sig_name(
                 sig
             ),
             pending_edges[sig][0].value,
             pending_edges[sig][0].cycle
             ));
    end
    dut_align = vif.align;
  endfunction

  function void check_client();
    client_rx_t seen = vif.client_rx;
    if (seen.valid) begin
      client_word_t expected;
      int latency;
      if (pending_words.size() == 0) fail("client word with no line word behind it");
      expected = pending_words.pop_front();
      latency = int'(cycle - expected.cycle);
      rx_latencies_seen[latency] = 1;
      if (rx_latency < 0) rx_latency = latency;
      else if (latency != rx_latency)
        fail($sformatf("receive latency %0d cycles, earlier %0d", latency, rx_latency));
      words_checked++;
      if (expected.check_markers) begin
        if (seen.sof !== expected.sof || int'(seen.row) != expected.row ||
            int'(seen.word) != expected.word)
          fail($sformatf(
               "client markers sof %0d row %0d word %0d, expected %0d %0d %0d (line word of cycle %0d, model OOF %0d, candidate word %0d, position %0d)",
               seen.sof,
               seen.row,
               seen.word,
               expected.sof,
               expected.row,
               expected.word,
               expected.cycle,
               expected.oof,
               expected.candidate_word,
               expected.position
               ));
      end
      if (expected.check_data) begin
        data_words_checked++;
        if (expected.ais) ais_words_checked++;
        if (seen.data !== expected.data)
          fail($sformatf(
               "client data at row %0d word %0d (ais %0d)\n  seen     %h\n  expected %h",
               expected.row,
               expected.word,
               expected.ais,
               seen.data,
               expected.data
               ));
      end
      if (expected.check_signal_fail && seen.signal_fail !== expected.signal_fail)
        fail($sformatf(
             "client signal fail %0d, expected %0d at row %0d word %0d",
             seen.signal_fail,
             expected.signal_fail,
             expected.row,
             expected.word
             ));
    end
    if (pending_words.size() > 0 && cycle > pending_words[0].cycle + late_cycles)
      fail($sformatf("line word of cycle %0d gave no client word", pending_words[0].cycle));
  endfunction

  function void check_sm_slot();
    slot_t slot = vif.slot;
    while (pending_frames.size() > 0 && !pending_frames[0].overhead)
    void'(pending_frames.pop_front());
    if (slot.start && slot.id == SLOT_SM && slot.overhead) begin
      bdo_frame_record expected;
      if (pending_frames.size() == 0) fail("SM slot with overhead for no frame in frame");
      expected = pending_frames.pop_front();
      slots_checked++;
      if (expected.mfas_known && slot.mfas != expected.mfas)
        fail($sformatf("SM slot MFAS %0d, expected %0d", slot.mfas, expected.mfas));
      if (expected.bip_valid && slot.bip != expected.bip)
        fail($sformatf("SM slot BIP-8 of frame N-2 is %02h, expected %02h", slot.bip, expected.bip
             ));
      if (expected.accept_known && slot.accept != expected.accept)
        fail($sformatf("SM slot accept %0d, expected %0d", slot.accept, expected.accept));
      if (slot.latch != expected.latch)
        fail($sformatf("SM slot latch %0d, expected %0d", slot.latch, expected.latch));
    end
    if (pending_frames.size() > 0 && cycle > pending_frames[0].cycle + 200)
      fail($sformatf(
           "no SM slot for the frame at cycle %0d (MFAS %0d)",
           pending_frames[0].cycle,
           pending_frames[0].mfas
           ));
  endfunction

  function void check_fec();
    if (pending_fec.size() == 0 || cycle < pending_fec[0].cycle + 300) return;
    if (vif.status.fec_corrected != pending_fec[0].corrected ||
        vif.status.fec_uncorrectable != pending_fec[0].uncorrectable)
      fail($sformatf(
           "latched FEC counts %0d corrected, %0d uncorrectable, expected %0d, %0d",
           vif.status.fec_corrected,
           vif.status.fec_uncorrectable,
           pending_fec[0].corrected,
           pending_fec[0].uncorrectable
           ));
    void'(pending_fec.pop_front());
    fec_latches_checked++;
  endfunction

  // Signal fail must be visible on the port while the line is stopped
  function void check_signal_fail_level();
    if (model.signal_fail && cycle > model.last_ais_change + late_cycles &&
        vif.client_rx.signal_fail !== 1'b1)
      fail("client signal fail low while the model holds it");
  endfunction

  // Every response arrived in its cycle
  task check_response_events();
    logic [APB_DATA_W-1:0] events;
    apb.read(REG_EVENT_STICKY, events);
    if (events[1:0] != 2'b00)
      fail($sformatf(
           "transmit response events %b (missing, unexpected) after %0d requests",
           {
             events[0], events[1]
           },
           requests_seen
           ));
  endtask

  // End of test: every prediction was matched
  task finish(input string name);
    wait_cycles(late_cycles + 300);
    for (int sig = 0; sig < 4; sig++)
      if (pending_edges[sig].size() > 0)
        fail($sformatf(
             "%s edge of cycle %0d never seen", align_sig_name(sig), pending_edges[sig][0].cycle));
    if (edge_delay != NO_DELAY) $display("DEFECT EDGE DELAY: %0d cycles", edge_delay);
    $display("%0d client requests answered", requests_seen);
    $display(
        "checked %0d client words (%0d data, %0d with ODU-AIS), %0d SM slots, %0d FEC latches, edges %0d/%0d/%0d/%0d",
        words_checked, data_words_checked, ais_words_checked, slots_checked, fec_latches_checked,
        edges_seen[0], edges_seen[1], edges_seen[2], edges_seen[3]);
    if (words_checked == 0) fail("no client word was checked");
    check_response_events();
    $display("TEST PASSED: %s", name);
    $finish;
  endtask

endclass
