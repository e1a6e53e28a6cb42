// line_tx follows every slot by exactly L + D cycles under several slot patterns
class tx_latency extends tx_test_base;
  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    min_frames_checked = 4;
  endfunction

  virtual task tx_body();
    int unsigned latency = CLIENT_LATENCY_TB;
    tx_slot_mode_e patterns[3] = '{TX_SLOTS_RANDOM, TX_SLOTS_CLUSTERED, TX_SLOTS_BACK_TO_BACK};
    void'($value$plusargs("latency=%d", latency));
    env.ctrl.tx.client_latency = 4'(latency);
    configure();
    check_from_next_frame();
    for (int round = 0; round < 2; round++)
      foreach (patterns[p]) begin
        mapper.slot_mode  = patterns[p];
        mapper.burst_left = 0;
        mapper.gap_left   = 0;
        wait_tx_frames(2);
        env.wait_cycles($urandom_range(300));
        mapper.slot_mode = TX_SLOTS_OFF;
        env.wait_cycles($urandom_range(100, 1));
      end
    mapper.slot_mode = TX_SLOTS_RANDOM;
    mapper.slot_percent = 30;
    wait_tx_frames(1);
    mapper.slot_mode = TX_SLOTS_OFF;
    env.wait_cycles(100);
    if (mapper.slot_cycle.size() != 0) env.fail("slots are still waiting for their line_tx words");
    $display("TX LATENCY: L %0d, D %0d", latency, mapper.depth);

    // Other latencies, changed while the slots are idle
    foreach (patterns[p]) begin
      env.ctrl.tx.client_latency = 4'($urandom);
      write_tx_ctrl();
      mapper.slot_mode = patterns[p];
      mapper.slot_percent = 87;
      mapper.burst_left = 0;
      mapper.gap_left = 0;
      wait_tx_frames(2);
      mapper.slot_mode = TX_SLOTS_OFF;
      env.wait_cycles(64);
      $display("TX LATENCY: L %0d, D %0d", env.ctrl.tx.client_latency, mapper.depth);
    end

    // A higher latency written while the slots run drops no word, and every
    // frame in flight is still compared
    if (env.ctrl.tx.client_latency < 4'd15) begin
      logic [31:0] data;
      mapper.slot_mode = TX_SLOTS_RANDOM;
      mapper.slot_percent = 87;
      wait_tx_frames(1);
      env.ctrl.tx.client_latency += 4'($urandom_range(15 - env.ctrl.tx.client_latency, 1));
      data = {19'h0, env.ctrl.tx.sm_iae, 3'h0, env.ctrl.tx.fec_pass, 2'h0, env.ctrl.tx.maint,
              env.ctrl.tx.client_latency};
      env.apb.write(REG_TX_CTRL, data);
      tx_model.reg_write(REG_TX_CTRL, data);
      wait_tx_frames(2);
      mapper.slot_mode = TX_SLOTS_OFF;
      env.wait_cycles(64);
      expect_model(mapper.latency_in_use == env.ctrl.tx.client_latency && mapper.last_drops == 0,
                   "the higher latency was taken with no word dropped");
      read_reg(EVENT_STICKY, data);
      if (data[3]) env.fail("LATENCY_DROP is set after a higher latency was written");
      $display("TX LATENCY: L %0d taken in traffic at cycle %0d", env.ctrl.tx.client_latency,
               mapper.take_cycle);
    end
  endtask
endclass
