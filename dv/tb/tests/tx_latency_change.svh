// Client latency changed up and down while the slots run
class tx_latency_change extends tx_test_base;
  localparam reg_addr_t TX_STATUS = 16'h0310;
  localparam reg_addr_t EVENT_MASK = 16'h058C;
  localparam logic [3:0] EVENT_LATENCY_DROP = 4'h8;
  localparam logic [3:0] EVENT_UNEXPECTED_RSP = 4'h2;
  localparam int STEPS = 10;
  localparam int unsigned LATENCIES[STEPS] = '{9, 2, 15, 0, 7, 6, 13, 1, 15, 4};
  localparam longint DRAIN_CYCLES = 24;

  bit answer_dropped;
  int status_reads;
  int drop_events;
  int strays_before;
  int irq_errors;  // reported at the end, so that the words are compared first
  string irq_error;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    min_frames_checked = 40;
    answer_dropped = $test$plusargs("answer_dropped");
    mapper.answer_dropped = answer_dropped;
    allow_unexpected_rsp = answer_dropped;
  endfunction

  function logic [31:0] tx_ctrl_word();
    return {
      19'h0,
      env.ctrl.tx.sm_iae,
      3'h0,
      env.ctrl.tx.fec_pass,
      2'h0,
      env.ctrl.tx.maint,
      env.ctrl.tx.client_latency
    };
  endfunction

  // LATENCY in TX_STATUS until it shows the new value. A read is decoded in
  // the third cycle of its transfer and shows the new value when the take
  // point came before that cycle.
  task poll_status(input int unsigned value, input int unsigned old);
    logic [31:0] data;
    longint      limit = env.cycle + 2 * FRAME_CYCLES;
    do begin
      longint      start = env.cycle;
      bit          taken;
      int unsigned expected;
      env.apb.read(TX_STATUS, data);
      taken = mapper.take_cycle >= mapper.write_cycle && mapper.take_cycle + 1 <= start + 3;
      expected = taken ? value : old;
      status_reads++;
      if (data != 32'(expected))
        env.fail($sformatf("TX_STATUS reads %08h, expected LATENCY %0d (write at cycle %0d, take at %0d, read decoded at %0d)",
                           data, expected, mapper.write_cycle, taken ? mapper.take_cycle : -1,
                           start + 3));
      if (env.cycle > limit)
        env.fail($sformatf("LATENCY still reads %0d two frames after the write of %0d", data, value));
    end while (data[3:0] != 4'(value));
  endtask

  // EVENT_STICKY once the words of the old latency are out: LATENCY_DROP
  // when the take dropped a word, UNEXPECTED_RSP when a dropped word was
  // answered in a cycle with no word due, never MISSING_RSP. The drop event
  // comes in the cycle after the first response due under the new value, and
  // irq rises two cycles after the event.
  task check_events(input int unsigned old, input longint written);
    logic [31:0] data;
    logic [ 3:0] expected = '0;
    while (env.cycle < mapper.take_cycle + longint'(old) + DRAIN_CYCLES) env.wait_cycles(1);
    if (mapper.last_drops > 0) expected |= EVENT_LATENCY_DROP;
    if (mapper.stray_sent != strays_before) expected |= EVENT_UNEXPECTED_RSP;
    read_reg(EVENT_STICKY, data);
    if (data[3:0] != expected)
      env.fail($sformatf("EVENT_STICKY reads %08h after a change from %0d to %0d with %0d words dropped and %0d answered, expected %0h",
                         data, old, mapper.latency_in_use, mapper.last_drops,
                         mapper.stray_sent - strays_before, expected));
    if (mapper.last_drops > 0) begin
      drop_events++;
      if (mapper.irq_rise != mapper.drop_event_cycle + 3) begin
        if (irq_errors == 0)
          irq_error = $sformatf("irq rose at cycle %0d, the first response under the new latency was due at %0d",
                                mapper.irq_rise, mapper.drop_event_cycle);
        irq_errors++;
      end
    end else if (mapper.irq_rise >= written) begin
      env.fail($sformatf("irq rose at cycle %0d with no word dropped", mapper.irq_rise));
    end
    if (data[3:0] != 4'h0) write_sticky(EVENT_STICKY);
    env.wait_cycles(2);
    if (vif.irq) env.fail("irq still high after LATENCY_DROP was cleared");
    if (mapper.last_drops > 0 && mapper.irq_fall != mapper.write_ready + 1)
      env.fail($sformatf("irq fell at cycle %0d, PREADY of the clear at %0d", mapper.irq_fall,
                         mapper.write_ready));
    strays_before = mapper.stray_sent;
  endtask

  task change_latency(input int unsigned value, input tx_slot_mode_e pattern);
    int unsigned old = mapper.latency_in_use;
    int          at_sof = mapper.takes_at_sof;
    longint      written;
    env.wait_cycles($urandom_range(FRAME_CYCLES));
    env.ctrl.tx.client_latency = 4'(value);
    written = env.cycle;
    env.apb.write(REG_TX_CTRL, tx_ctrl_word());
    tx_model.reg_write(REG_TX_CTRL, tx_ctrl_word());
    env.client_latency = value;
    poll_status(value, old);
    check_events(old, written);

    // With a word in flight in every cycle only a frame start takes the value
    if (pattern == TX_SLOTS_EVERY_CYCLE && old > 0)
      expect_model(mapper.takes_at_sof == at_sof + 1,
                   $sformatf("with a slot in every cycle the change from %0d to %0d came at word 0 of row 1",
                             old, value));
  endtask

  // Every level terminated and every channel inserted, so that the whole
  // overhead of each frame is the block's and is compared across the takes
  virtual task tx_body();
    tx_slot_mode_e patterns[3] = '{TX_SLOTS_RANDOM, TX_SLOTS_BACK_TO_BACK, TX_SLOTS_EVERY_CYCLE};
    int            takes;
    int            takes_before;  // the setup write of the latency is taken too
    terminate_all();
    for (int t = 1; t < num_trails(env.cfg); t++) env.ctrl.trail[t].tx_stat = 3'($urandom);
    env.ctrl.tx.sm_iae   = 1'b1;
    env.ctrl.tx.fec_pass = 1'($urandom);
    short_integration();
    restart_configured();
    if (env.cfg.ftfl) write_reg(FTFL_CTRL, 32'h0000_0301);
    if (env.cfg.aps) begin
      write_reg(APS_CTRL, {20'h003, 1'b0, 3'($urandom), 4'h1});
      write_reg(APS_TX_VALUE, $urandom);
    end
    if (env.cfg.gcc) begin
      write_reg(GCC_CTRL, {16'h0, 8'hA5, 8'h03});
      for (int c = 0; c < 3; c++) mapper.gcc_source[c] = 1'($urandom);
    end
    mapper.slot_mode = TX_SLOTS_RANDOM;
    fill_tx_ram(EXPECTED_PT_RESET, 8'($urandom));
    wait_in_frame(8);
    env.wait_frames(4);
    tx_model.check_bei = 1;
    tx_model.check_bdi = 1;
    tx_model.bwd_from_frame = mapper.request_frame + 1;
    env.apb.write(EVENT_MASK, 32'(EVENT_LATENCY_DROP));
    check_from_next_frame();
    takes_before = mapper.takes;
    foreach (patterns[p]) begin
      int drops = mapper.words_dropped;
      int at_sof = mapper.takes_at_sof;
      mapper.slot_mode = patterns[p];
      mapper.slot_percent = 87;
      mapper.burst_left = 0;
      mapper.gap_left = 0;
      wait_tx_frames(1);
      foreach (LATENCIES[i]) change_latency(LATENCIES[i], patterns[p]);
      wait_tx_frames(2);
      $display("TX LATENCY CHANGE: %s slots, %0d takes at word 0 of row 1, %0d words dropped",
               patterns[p].name(), mapper.takes_at_sof - at_sof, mapper.words_dropped - drops);
    end
    mapper.slot_mode = TX_SLOTS_OFF;
    env.wait_cycles(64);
    if (mapper.slot_cycle.size() != 0) env.fail("slots are still waiting for their line_tx words");
    takes = mapper.takes - takes_before;
    $display("TX LATENCY CHANGE: %0d takes, %0d at word 0 of row 1, %0d words dropped, %0d drop events, %0d TX_STATUS reads, %0d dropped words answered (%0d in a cycle with a word due)",
             takes, mapper.takes_at_sof, mapper.words_dropped, drop_events, status_reads,
             mapper.stray_sent, mapper.stray_skipped);
    expect_model(takes == STEPS * 3, $sformatf("%0d latency takes for %0d writes", takes, STEPS * 3));
    expect_model(drop_events > 0, "a lower latency dropped words");
    if (answer_dropped) expect_model(mapper.stray_sent > 0, "a dropped word was answered");
    if (irq_errors > 0)
      env.fail($sformatf("%0d of %0d drop events raised irq out of time, the first: %s", irq_errors,
                         drop_events, irq_error));
  endtask
endclass
