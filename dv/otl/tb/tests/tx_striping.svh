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

// TX_LATENCY written while the slots run. Each new value must be taken in the
// first cycle in which no earlier slot awaits its word, and every lane_tx word
// must leave the latency in use for its slot plus 3 cycles after it.
class tx_latency_traffic extends tx_striping;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  function int takes();
    return env.tx_take_cycles.size();
  endfunction

  // A gap of one cycle less than the latency in use takes nothing
  task short_gap();
    if (env.tx_latency_in_use == 0) return;
    env.slot_gap_after_next(env.tx_latency_in_use - 1);
    expect_that(env.tx_take_cycles.size() == 0 || env.tx_take_cycles[$] <= env.tx_gap_slot,
                "no take after a gap one cycle short of the latency");
  endtask

  // A gap of exactly the latency in use takes the new value at the slot after it
  task exact_gap();
    if (env.tx_latency_in_use == env.tx_latency_written) return;
    env.slot_gap_after_next(env.tx_latency_in_use);
    expect_that(env.tx_latency_in_use == env.tx_latency_written,
                "the new latency taken at the slot after a gap of the old latency");
  endtask

  task run_frames(input int count);
    wait_tx_frames(int'(env.tx_model.frame) + count);
  endtask

  virtual task body();
    int expected_takes;
    env.apply_ctrl();
    start_slots();
    run_frames(2);
    expected_takes = takes();

    // Higher, written in traffic
    env.write_tx_latency(9);
    env.wait_cycles($urandom_range(60, 20));
    short_gap();
    exact_gap();
    expected_takes++;
    run_frames(1);

    // Lower, written while the words of the last slots are in flight
    env.tx_gap_request = env.tx_latency_in_use + 12;
    while (env.tx_gap_left <= 0) env.wait_cycles(1);
    env.write_tx_latency(2);
    while (env.tx_gap_left >= 0) env.wait_cycles(1);
    expect_that(env.tx_latency_in_use == 2, "the latency taken in the gap");
    expected_takes++;
    run_frames(1);

    // To 0 in traffic, then 63 from 0, which needs no gap
    env.write_tx_latency(0);
    env.wait_cycles($urandom_range(60, 20));
    exact_gap();
    expected_takes++;
    run_frames(1);
    env.write_tx_latency(63);
    expect_that(env.tx_latency_in_use == 63, "63 taken in the cycle of the write from 0");
    expected_takes++;
    run_frames(1);

    // Two writes before a take: only the second is taken
    env.write_tx_latency(17);
    env.wait_cycles($urandom_range(30, 5));
    env.write_tx_latency(1);
    short_gap();
    exact_gap();
    expected_takes++;
    run_frames(1);

    // Higher again in traffic, then back through the stopped-slot procedure
    env.write_tx_latency(5);
    env.wait_cycles($urandom_range(60, 20));
    exact_gap();
    expected_takes++;
    run_frames(1);
    env.ctrl.tx_latency = 6'd4;
    env.apply_ctrl();
    expected_takes++;
    run_frames(2);

    expect_that(takes() == expected_takes, $sformatf(
                "%0d latency takes, expected %0d", takes(), expected_takes));
    check_no_tx_events();
    $display("TX_LATENCY takes in cycles %p", env.tx_take_cycles);
    min_tx_words = 8 * FRAME_WORDS;
  endtask
endclass
