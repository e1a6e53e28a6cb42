// Transmit striping of every lane_tx word against the lane model
class tx_striping extends bdo_otl_test_base;
  int frames = 6;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    min_rx_words = 0;
    env.rx_drive = 0;
    if (name == "tx_striping_llm_wrap") frames = 245;
    if (name == "tx_striping_bursts") begin
      env.slot_gap.mode = GAP_BACK_TO_BACK;
      env.slot_gap.burst_max = 64;
    end
    if (name == "tx_striping_ppm") env.slot_gap.ppm = 100;
    void'($value$plusargs("frames=%d", frames));
  endfunction

  virtual task body();
    if (name == "tx_striping_latency_0") env.ctrl.tx_latency = 6'd0;
    if (name == "tx_striping_latency_63") env.ctrl.tx_latency = 6'd63;
    if (name == "tx_striping_no_insert") env.ctrl.llm_insert = 1'b0;
    env.apply_ctrl();
    start_slots();
    wait_tx_frames(frames);
    min_tx_words = frames * FRAME_WORDS - FRAME_WORDS;
    expect_that(env.tx_model.sof_errors == 0 && env.tx_model.missing_words == 0,
                "the stimulus had no interface error");
    check_no_tx_events();
  endtask

  task wait_tx_frames(input int count);
    longint limit = env.cycle + longint'(count + 3) * FRAME_PERIOD_DEFAULT * 2;
    while (env.tx_model.frame < count) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("fewer than %0d transmit frames were sent", count));
    end
    env.wait_cycles(100);
  endtask

  // None of the transmit sticky bits is set
  task check_no_tx_events();
    logic [31:0] sticky;
    env.apb.read(OTL_REG_BLOCK_STICKY, sticky);
    if (sticky[OTL_BLOCK_TX_SOF_ERROR:OTL_BLOCK_TX_MISSING] != 3'b000)
      env.fail($sformatf("BLOCK_STICKY %08h has a transmit bit set", sticky));
    foreach (env.event_pulses[i])
      if (env.event_pulses[i] != 0) env.fail($sformatf("transmit event %0d pulsed", i));
  endtask
endclass

// The lane_tx delay from the slot is TX_LATENCY plus one constant
class tx_latency_sweep extends tx_striping;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  virtual task body();
    int latencies[] = '{0, 1, 17, 63, 5};
    int depth = -1;
    foreach (latencies[i]) begin
      if (i > 0) restart(4);
      env.ctrl.tx_latency = 6'(latencies[i]);
      env.apply_ctrl();
      start_slots();
      wait_tx_frames(2);
      if (env.lane_tx_latency < 0) env.fail("no lane_tx word");
      if (depth < 0) depth = env.lane_tx_latency - latencies[i];
      else if (env.lane_tx_latency - latencies[i] != depth)
        env.fail($sformatf(
                 "lane_tx %0d cycles after the slot with TX_LATENCY %0d, earlier depth %0d",
                 env.lane_tx_latency,
                 latencies[i],
                 depth
                 ));
      check_no_tx_events();
    end
    min_tx_words = FRAME_WORDS;
    $display("transmit depth %0d cycles beyond TX_LATENCY", depth);
  endtask
endclass
