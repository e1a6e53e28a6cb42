// ENVIRONMENT

// Called at every negedge once the inputs of the next edge are driven, so an
// observer sees the inputs and the outputs of the same cycle on the interface.
virtual class bdo_otl_observer;
  pure virtual function void sample(input longint cycle);
  // A reset of the DUT starts at this cycle
  virtual function void reset(input longint cycle);
  endfunction
endclass

typedef struct {
  longint cycle;
  word_t  data;
  bit     sof;
} tx_response_t;

// A slot of the transmitter, with its lane_tx word once its own word is due
typedef struct {
  tx_slot_t   slot;
  bit         resolved;
  tx_expect_t expected;
} tx_lane_slot_t;

localparam int TX_LANE_DELAY = 3;  // lane_tx after the otu_tx word of its slot

class bdo_otl_env;

  virtual bdo_otl_tb_if vif;
  bdo_otl_cfg_t         cfg;
  bdo_otl_far_end       far_end;
  bdo_otl_apb_master    apb;
  bdo_otl_rx_scoreboard rx_sb;
  bdo_otl_stream        tx_stream;
  bdo_otl_tx_model      tx_model;
  bdo_otl_gap_pattern   slot_gap;
  bdo_otl_observer      observers          [$];

  longint               cycle;
  longint               accept_from        = 64'h1 << 40;  // first cycle whose inputs count
  otl_ctrl_t            ctrl;
  bit                   verbose;

  // Receive
  bit                   rx_drive           = 1;
  int                   strobes_requested;

  // Transmit stimulus
  bit                   tx_slots;  // slots are driven
  longint               tx_frame;  // next source word
  int                   tx_index;
  int                   tx_missing;  // slots left without their word, never a word 0
  int                   tx_unexpected;  // words to send without a slot
  int                   tx_sof_shift;  // words skipped (positive) or repeated before the next sof
  int                   tx_solid_words;  // slots in every cycle for this many words before word 0
  bit                   tx_answer_dropped;  // the stand-in still answers dropped slots when it can
  int                   tx_gap_request     = -1;  // empty cycles after the next slot
  int                   tx_gap_left        = -1;
  longint               tx_gap_slot;  // cycle of the slot that started the last gap
  tx_response_t         tx_responses       [$];
  tx_response_t         tx_strays          [$];  // answers of dropped slots
  bit                   tx_word_due        [longint];  // cycles in which the stand-in sends a word
  longint               tx_word_zero_cycles[$];  // slots of word 0 of the stand-in's frames
  tx_lane_slot_t        tx_lane_slots      [$];
  longint               tx_dropped_lane    [longint];  // lane_tx cycle of a dropped slot, its slot
  bit                   loopback;

  // Transmit latency. The framer stand-in takes a new value as the framer
  // takes CLIENT_LATENCY, and the transmitter as TX_LATENCY is taken.
  int                   tx_latency_written;  // TX_LATENCY as the DUT holds it
  int                   tx_latency_in_use;
  bdo_otl_tx_take       tx_take;
  bdo_otl_tx_take       answer_take;
  longint               tx_take_cycles     [$];
  longint               tx_slots_dropped;
  int                   lane_tx_latency    = -1;  // last measured

  // Results
  longint               slots_sent;
  longint               lane_tx_checked;
  longint               lane_tx_data_checked;
  longint               lane_tx_zero;
  longint               unexpected_sent;
  longint               missing_sent;
  longint               sof_shifts_sent;
  longint               strays_sent;
  longint               event_pulses       [3];  // missing, unexpected, sof error
  longint               event_predicted    [3];  // the same from the model

  function new(input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    this.vif = vif;
    this.cfg = cfg;
    far_end = new({$urandom, $urandom});
    tx_stream = new({$urandom, $urandom});
    tx_model = new();
    tx_take = new();
    answer_take = new();
    slot_gap = new();
    apb = new(vif);
    rx_sb = new(far_end, far_end.arrivals);
    ctrl = default_ctrl();
  endfunction

  function void fail(input string message);
    $display("FAIL at cycle %0d: %s", cycle, message);
    $fatal(1, message);
  endfunction

  // CONFIGURATION
  function otl_ctrl_t default_ctrl();
    otl_ctrl_t value = '0;
    value.frame_period = period_t'(FRAME_PERIOD_DEFAULT);
    value.lof_periods = integration_t'(INTEGRATION_DEFAULT);
    value.lor_periods = integration_t'(INTEGRATION_DEFAULT);
    value.lol_periods = integration_t'(INTEGRATION_DEFAULT);
    value.high_skew_words = skew_t'(63);
    value.llm_restore = cfg.llm_restore;
    value.llm_insert = cfg.llm_insert;
    value.tx_latency = 6'd4;
    return value;
  endfunction

  task set_integration(input int unsigned periods);
    ctrl.lof_periods = integration_t'(periods);
    ctrl.lor_periods = integration_t'(periods);
    ctrl.lol_periods = integration_t'(periods);
    apply_ctrl();
  endtask

  // Slots stop while the response latency changes, so no word is in flight
  task apply_ctrl();
    bit slots = tx_slots;
    if (tx_slots && (int'(ctrl.tx_latency) != tx_latency_written ||
                     int'(ctrl.tx_latency) != tx_latency_in_use)) begin
      tx_slots = 0;
      wait_cycles(80);
    end
    program_registers();
    rx_sb.llm_restore = ctrl.llm_restore;
    tx_model.llm_insert = ctrl.llm_insert;
    wait_cycles(2);
    tx_slots = slots;
  endtask

  task program_registers();
    apb.write(OTL_REG_FRAME_CTRL, {22'h0, ctrl.frame_period});
    apb.write(OTL_REG_LANE_CTRL, {4'h0, ctrl.lor_periods, 4'h0, ctrl.lof_periods});
    apb.write(OTL_REG_ALIGN_CTRL, {8'h0, ctrl.high_skew_words, 4'h0, ctrl.lol_periods});
    apb.write(OTL_REG_LLM_CTRL, {30'h0, ctrl.llm_insert, ctrl.llm_restore});
    apb.write(OTL_REG_TX_CTRL, {26'h0, ctrl.tx_latency});
  endtask

  // A new latency written while the slots run
  task write_tx_latency(input int latency);
    ctrl.tx_latency = 6'(latency);
    apb.write(OTL_REG_TX_CTRL, {26'h0, ctrl.tx_latency});
  endtask

  // Exactly `cycles` cycles without a slot after the next slot, then a slot
  task slot_gap_after_next(input int cycles);
    tx_gap_request = cycles;
    while (tx_gap_request >= 0 || tx_gap_left >= 0) wait_cycles(1);
  endtask

  // RESET
  // The two synchronizer cycles after release still ignore the inputs.
  task reset(input longint low_cycles);
    vif.rst_n   = 1'b0;
    accept_from = cycle + low_cycles + 2;
    clear_for_reset();
    repeat (low_cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  function void clear_for_reset();
    rx_sb.reset();
    tx_model.reset();
    tx_responses.delete();
    tx_strays.delete();
    tx_word_due.delete();
    tx_word_zero_cycles.delete();
    tx_lane_slots.delete();
    tx_dropped_lane.delete();
    foreach (event_pulses[i]) event_pulses[i] = 0;
    foreach (event_predicted[i]) event_predicted[i] = 0;
    tx_slots = 0;
    tx_gap_request = -1;
    tx_gap_left = -1;
    tx_latency_written = 0;
    tx_latency_in_use = 0;
    tx_take.reset(0);
    answer_take.reset(0);
    tx_take_cycles.delete();
    tx_slots_dropped = 0;
    lane_tx_latency = -1;
    ctrl = default_ctrl();
    rx_sb.llm_restore = ctrl.llm_restore;
    tx_model.llm_insert = ctrl.llm_insert;
    foreach (observers[i]) observers[i].reset(cycle);
  endfunction

  // The transmit source starts at a random word, so words before the first sof are dropped
  function void start_tx_source(input bit mid_frame = 1);
    tx_frame = 0;
    tx_index = mid_frame ? $urandom_range(FRAME_WORDS - 1, 1) : 0;
  endfunction

  // MAIN LOOP
  task start();
    vif.lane_rx = '0;
    vif.lane_tx_slot = 1'b0;
    vif.otu_tx = '0;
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
        foreach (observers[i]) observers[i].sample(cycle);
      end
    join_none
  endtask

  // Waits whole cycles, ending at a negedge after the drivers have run
  task wait_cycles(input longint count);
    repeat (count) @(negedge vif.clk);
    #0;
  endtask

  task wait_frames(input int count);
    wait_cycles(longint'(count) * FRAME_PERIOD_DEFAULT);
  endtask

  // DRIVERS
  function void drive_inputs();
    bit accepted = cycle >= accept_from;
    lane_rx_t [PHY_LANES-1:0] lanes;

    // Receive lanes
    if (accepted && rx_drive) far_end.drive(cycle, lanes);
    else
      for (int p = 0; p < PHY_LANES; p++) begin
        lanes[p].valid = 1'($urandom);
        lanes[p].data  = {$urandom, $urandom, 16'($urandom)};
      end
    vif.lane_rx = lanes;

    // One-second strobe
    vif.one_second = 1'b0;
    if (accepted && strobes_requested > 0) begin
      strobes_requested--;
      vif.one_second = 1'b1;
    end

    drive_transmit(accepted);
  endfunction

  function bit next_slot(input bit accepted);
    bit slot;
    if (!accepted || !tx_slots) return 0;
    if (tx_gap_left > 0) begin
      tx_gap_left--;
      return 0;
    end
    if (tx_gap_left == 0) begin
      tx_gap_left = -1;
      slot = 1;
    end else begin
      slot = slot_gap.next();
      if (tx_solid_words > 0 && (tx_index == 0 || tx_index >= FRAME_WORDS - tx_solid_words))
        slot = 1;
    end
    if (slot && tx_gap_request >= 0) begin
      tx_gap_left = tx_gap_request;
      tx_gap_request = -1;
      tx_gap_slot = cycle;
    end
    return slot;
  endfunction

  function void drive_transmit(input bit accepted);
    bit        slot = next_slot(accepted);
    bit        answer_word_zero;
    otu_word_t word = '0;
    tx_slot_t  due_slot;

    if (slot && tx_sof_shift != 0 && tx_index > 8 && tx_index < FRAME_WORDS - 8) begin
      tx_index += tx_sof_shift;
      tx_sof_shift = 0;
      sof_shifts_sent++;
    end
    answer_word_zero = slot && tx_index == 0;

    // Stand-in take point: the answers of dropped slots are not sent, or sent
    // only in cycles in which no other answer is due
    if (answer_take.take(cycle, slot, answer_word_zero)) begin
      foreach (answer_take.dropped[i]) tx_word_due.delete(answer_take.dropped[i].due);
      while (tx_responses.size() > 0 && tx_responses[$].cycle >= cycle + answer_take.in_use) begin
        if (tx_answer_dropped) tx_strays.push_front(tx_responses[$]);
        void'(tx_responses.pop_back());
      end
    end

    // Transmitter take point: a dropped slot expects no word and gives no lane_tx word
    if (tx_take.take(cycle, slot, tx_take.next_is_word_zero())) begin
      tx_take_t taken = tx_take.takes[$];
      tx_take_cycles.push_back(cycle);
      tx_latency_in_use = tx_take.in_use;
      foreach (tx_take.dropped[i])
        tx_dropped_lane[tx_take.dropped[i].due + TX_LANE_DELAY] = tx_take.dropped[i].cycle;
      foreach (tx_take.dropped[i])
      foreach (tx_lane_slots[j])
      if (tx_lane_slots[j].slot.ordinal == tx_take.dropped[i].ordinal) begin
        tx_lane_slots.delete(j);
        break;
      end
      tx_slots_dropped += taken.drops;
      if (verbose)
        $display("cycle %0d: TX_LATENCY %0d taken from %0d %s, %0d slots dropped", cycle,
                 taken.to, taken.from, taken.word_zero ? "at a word-0 slot" : "with no slot awaiting",
                 taken.drops);
    end

    vif.lane_tx_slot = slot;
    if (slot) begin
      tx_response_t  response;
      tx_lane_slot_t entry;
      bit            present = 1;
      slots_sent++;
      if (answer_word_zero) begin
        tx_word_zero_cycles.push_back(cycle);
        if (tx_word_zero_cycles.size() > 16) void'(tx_word_zero_cycles.pop_front());
      end
      response.cycle = answer_take.launch(cycle).due;
      tx_word_due[response.cycle] = 1;
      response.data = tx_stream.word(tx_frame, tx_index);
      response.sof = tx_index == 0;
      if (tx_missing > 0 && tx_index != 0 && $urandom_range(3) == 0) begin
        tx_missing--;
        missing_sent++;
        present = 0;
      end
      tx_index++;
      if (tx_index >= FRAME_WORDS) begin
        tx_index = 0;
        tx_frame++;
      end
      if (present) tx_responses.push_back(response);
      entry.slot = tx_take.launch(cycle);
      entry.resolved = 0;
      tx_lane_slots.push_back(entry);
    end

    while (tx_strays.size() > 0 && tx_strays[0].cycle < cycle) void'(tx_strays.pop_front());
    if (tx_responses.size() > 0 && tx_responses[0].cycle == cycle) begin
      tx_response_t response = tx_responses.pop_front();
      word.valid = 1'b1;
      word.data  = response.data;
      word.sof   = response.sof;
    end else if (tx_strays.size() > 0 && tx_strays[0].cycle == cycle) begin
      tx_response_t response = tx_strays.pop_front();
      strays_sent++;
      word.valid = 1'b1;
      word.data  = response.data;
      word.sof   = response.sof;
    end else if (accepted && tx_unexpected > 0 && $urandom_range(7) == 0 &&
                 !tx_word_due.exists(cycle)) begin
      tx_unexpected--;
      unexpected_sent++;
      word.valid = 1'b1;
      word.data  = {10{$urandom}};
      word.sof   = 1'b0;
    end
    if (tx_word_due.exists(cycle)) tx_word_due.delete(cycle);
    vif.otu_tx = word;
    void'(answer_take.due(cycle, due_slot));

    // The transmitter's view of the word: a slot's own word, a missing one, or
    // a word without a slot
    if (tx_take.due(cycle, due_slot)) begin
      tx_expect_t expected = tx_model.take(word.valid, word.data, word.sof);
      if (!word.valid) event_predicted[0]++;
      if (word.valid && word.sof && !tx_take.sof_taken(cycle, due_slot.ordinal))
        fail("a sof restarts the word count in the cycle of a slot that decides a take");
      foreach (tx_lane_slots[j])
      if (tx_lane_slots[j].slot.ordinal == due_slot.ordinal) begin
        tx_lane_slots[j].resolved = 1;
        tx_lane_slots[j].expected = expected;
        break;
      end
    end else if (word.valid) event_predicted[1]++;
    event_predicted[2] = longint'(tx_model.sof_errors);
  endfunction

  function string status_text();
    string text = $sformatf("aligned %0d ool %0d lol %0d map %0d duplicate %0d, positions",
                            vif.block_status.aligned, vif.block_status.ool, vif.block_status.lol,
                            vif.map_valid, vif.duplicate);
    for (int s = 0; s < OTL_LANES; s++) begin
      lane_status_t status = vif.lane_status[s];
      text = {text, status.oof ? " -" : status.oor ? " ?" : $sformatf(" %0d", status.number)};
    end
    return text;
  endfunction

  // CHECKS
  function void check_outputs();
    string problem;
    if (verbose && cycle % (10 * FRAME_PERIOD_DEFAULT) == 0)
      $display("cycle %0d: %s", cycle, status_text());
    if (cycle < accept_from) return;
    problem = rx_sb.sample(cycle, vif.otu_rx, vif.block_status.aligned);
    if (problem != "") fail(problem);
    watch_tx_ctrl();
    check_lane_tx();
    if (vif.tx_events.missing) event_pulses[0]++;
    if (vif.tx_events.unexpected) event_pulses[1]++;
    if (vif.tx_events.sof_error) event_pulses[2]++;
  endfunction

  // TX_CTRL holds a written value from the cycle of the write's PREADY on
  function void watch_tx_ctrl();
    apb_req_t request = vif.apb_req;
    if (!request.psel || !request.penable || !request.pwrite || !vif.apb_rsp.pready) return;
    if (vif.apb_rsp.pslverr || request.paddr[APB_ADDR_W-1:2] != OTL_REG_TX_CTRL[APB_ADDR_W-1:2])
      return;
    if (!request.pstrb[0]) return;
    tx_latency_written = int'(request.pwdata[5:0]);
    tx_take.written = tx_latency_written;
    answer_take.written = tx_latency_written;
  endfunction

  function void check_lane_tx();
    if (vif.lane_tx.valid) begin
      tx_lane_slot_t entry;
      int            latency;
      int            expected_latency;
      // A dropped slot due with the take slot's word shares its lane_tx cycle
      if (tx_dropped_lane.exists(cycle) && (tx_lane_slots.size() == 0 ||
          tx_lane_slots[0].slot.cycle + longint'(tx_lane_slots[0].slot.latency + TX_LANE_DELAY) !=
          cycle))
        fail($sformatf("lane_tx word for the slot of cycle %0d, which a latency take dropped",
                       tx_dropped_lane[cycle]));
      if (tx_lane_slots.size() == 0) fail("lane_tx valid with no slot behind it");
      entry = tx_lane_slots.pop_front();
      expected_latency = entry.slot.latency + TX_LANE_DELAY;
      latency = int'(cycle - entry.slot.cycle);
      // Reported for the first slot after reset and after every take
      if (lane_tx_latency < 0 || lane_tx_latency != expected_latency)
        $display("TX LATENCY: lane_tx %0d cycles after its slot with TX_LATENCY %0d", latency,
                 entry.slot.latency);
      lane_tx_latency = latency;
      if (latency != expected_latency)
        fail($sformatf(
             "lane_tx %0d cycles after the slot of cycle %0d, expected %0d (TX_LATENCY %0d)",
             latency,
             entry.slot.cycle,
             expected_latency,
             entry.slot.latency
             ));
      if (!entry.resolved) fail($sformatf("lane_tx for the slot of cycle %0d before its word",
                                          entry.slot.cycle));
      lane_tx_checked++;
      if (vif.lane_tx.data !== entry.expected.data)
        fail($sformatf(
             "lane_tx word of slot %0d (lane word %0d)\n  seen     %h\n  expected %h",
             entry.slot.cycle,
             entry.expected.tag,
             vif.lane_tx.data,
             entry.expected.data
             ));
      lane_tx_data_checked++;
      if (entry.expected.tag == NEVER) lane_tx_zero++;
      if (tx_dropped_lane.size() > 64) begin
        longint oldest;
        void'(tx_dropped_lane.first(oldest));
        tx_dropped_lane.delete(oldest);
      end
      if (loopback) far_end.loop_push(vif.lane_tx.data, entry.expected.tag);
    end
    if (tx_lane_slots.size() > 0 &&
        cycle >= tx_lane_slots[0].slot.cycle + longint'(tx_lane_slots[0].slot.latency + TX_LANE_DELAY))
      fail($sformatf(
           "the slot of cycle %0d gave no lane_tx word %0d cycles later",
           tx_lane_slots[0].slot.cycle,
           tx_lane_slots[0].slot.latency + TX_LANE_DELAY
           ));
  endfunction

  // End of test
  task finish(input string name);
    wait_cycles(200);
    if (tx_lane_slots.size() > 0 && tx_slots)
      $display("%0d slots still in flight", tx_lane_slots.size());
    $display("%s", rx_sb.summary());
    $display("lane_tx: %0d slots, %0d words, %0d with data checked, %0d of them all-zero",
             slots_sent, lane_tx_checked, lane_tx_data_checked, lane_tx_zero);
    if (tx_take.takes.size() > 0)
      $display("TX_LATENCY: %0d takes, %0d slots dropped", tx_take.takes.size(), tx_slots_dropped);
    $display("TEST PASSED: %s", name);
    $finish;
  endtask

endclass
