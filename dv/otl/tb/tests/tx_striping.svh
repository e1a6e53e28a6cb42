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

// LATENCY CHANGE HELPERS
// A new TX_LATENCY is taken in the first cycle from its write in which no
// earlier slot awaits its word, or at a word-0 slot. The stand-in answers as
// the framer would, so with slots in traffic both take at the same word-0 slot.
class tx_latency_base extends tx_striping;
  int expected_takes;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
  endfunction

  function int takes();
    return env.tx_take_cycles.size();
  endfunction

  task run_frames(input int count);
    wait_tx_frames(int'(env.tx_model.frame) + count);
  endtask

  // Returns once the slot of word `index` of the stand-in's next frame has gone
  task wait_word(input int index);
    longint limit = env.cycle + 3 * FRAME_PERIOD_DEFAULT;
    while (env.tx_index != 0 || !env.tx_slots) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail("no word-0 slot in three frame periods");
    end
    while (env.tx_index <= index) begin
      env.wait_cycles(1);
      if (env.cycle > limit) env.fail($sformatf("no slot of word %0d", index));
    end
  endtask

  task wait_take(input longint max_cycles);
    longint limit = env.cycle + max_cycles;
    while (env.tx_take.pending()) begin
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("TX_LATENCY %0d not taken in %0d cycles", env.tx_latency_written,
                           max_cycles));
    end
  endtask

  function tx_take_t last_take();
    return env.tx_take.takes[$];
  endfunction

  // The stand-in took the same value in the same cycle, and at its word-0 slot
  function void expect_word_zero_take();
    tx_take_t taken = last_take();
    bit       at_slot = 0;
    foreach (env.tx_word_zero_cycles[i]) if (env.tx_word_zero_cycles[i] == taken.cycle) at_slot = 1;
    expect_that(taken.word_zero && at_slot, $sformatf(
                "TX_LATENCY %0d taken in cycle %0d at the word-0 slot", taken.to, taken.cycle));
    expect_that(env.answer_take.takes.size() > 0 && env.answer_take.takes[$].cycle == taken.cycle &&
                env.answer_take.takes[$].drops == taken.drops,
                "the stand-in took the same value at the same slot and dropped the same answers");
  endfunction

  function void expect_gap_take();
    tx_take_t taken = last_take();
    expect_that(!taken.word_zero && taken.drops == 0, $sformatf(
                "TX_LATENCY %0d taken in cycle %0d with no slot awaiting", taken.to, taken.cycle));
  endfunction

  // Event pulses and the transmit sticky bits against the model, then cleared
  task check_tx_against_model();
    logic [31:0] sticky;
    logic [ 2:0] expected;
    foreach (env.event_pulses[i])
      if (env.event_pulses[i] != env.event_predicted[i])
        env.fail($sformatf("%0d pulses of transmit event %0d, the model predicts %0d",
                           env.event_pulses[i], i, env.event_predicted[i]));
    env.apb.read(OTL_REG_BLOCK_STICKY, sticky);
    foreach (expected[i]) expected[i] = env.event_predicted[i] > 0;
    if (sticky[OTL_BLOCK_TX_SOF_ERROR:OTL_BLOCK_TX_MISSING] != expected)
      env.fail($sformatf("BLOCK_STICKY %08h, the model predicts transmit bits %b", sticky,
                         expected));
  endtask

  task clear_tx_sticky();
    env.apb.write(OTL_REG_BLOCK_STICKY, 32'h0000_0700);
    foreach (env.event_pulses[i]) begin
      env.event_pulses[i] = 0;
      env.event_predicted[i] = 0;
    end
    env.tx_model.sof_errors = 0;
  endtask
endclass

// TX_LATENCY written while the slots run. Values meant for a gap are written
// early in a frame, so that no word-0 slot comes first. Every lane_tx word
// must leave the latency of its slot plus 3 cycles after it.
class tx_latency_traffic extends tx_latency_base;
  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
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

  virtual task body();
    env.apply_ctrl();
    start_slots();
    run_frames(2);
    expected_takes = takes();

    // Higher, written early in a frame and taken after a gap
    wait_word(20);
    env.write_tx_latency(9);
    env.wait_cycles($urandom_range(60, 20));
    short_gap();
    exact_gap();
    expect_gap_take();
    expected_takes++;
    run_frames(1);

    // Lower, written while the words of the last slots are in flight
    env.tx_gap_request = env.tx_latency_in_use + 12;
    while (env.tx_gap_left <= 0) env.wait_cycles(1);
    env.write_tx_latency(2);
    while (env.tx_gap_left >= 0) env.wait_cycles(1);
    expect_that(env.tx_latency_in_use == 2, "the latency taken in the gap");
    expect_gap_take();
    expected_takes++;
    run_frames(1);

    // To 0 early in a frame, then 63 from 0, which needs no gap
    wait_word(20);
    env.write_tx_latency(0);
    env.wait_cycles($urandom_range(60, 20));
    exact_gap();
    expect_gap_take();
    expected_takes++;
    run_frames(1);
    env.write_tx_latency(63);
    expect_that(env.tx_latency_in_use == 63, "63 taken in the cycle of the write from 0");
    expected_takes++;
    run_frames(1);

    // Two writes before a take: only the second is taken
    wait_word(20);
    env.write_tx_latency(17);
    env.wait_cycles($urandom_range(30, 5));
    env.write_tx_latency(1);
    short_gap();
    exact_gap();
    expect_that(last_take().to == 1, "only the second value taken");
    expected_takes++;
    run_frames(1);

    // Higher again early in a frame, then back through the stopped-slot procedure
    wait_word(20);
    env.write_tx_latency(5);
    env.wait_cycles($urandom_range(60, 20));
    exact_gap();
    expected_takes++;
    run_frames(1);
    env.ctrl.tx_latency = 6'd4;
    env.apply_ctrl();
    expected_takes++;
    run_frames(2);

    // Higher and then lower with no gap, each taken at the next word-0 slot. The
    // lower one drops the slots before it whose words would come too late.
    wait_word($urandom_range(300, 20));
    env.write_tx_latency(12);
    wait_take(2 * FRAME_PERIOD_DEFAULT);
    expect_word_zero_take();
    expect_that(last_take().drops == 0, "no slot dropped by a higher latency");
    expected_takes++;
    run_frames(1);
    wait_word($urandom_range(300, 20));
    env.write_tx_latency(6);
    wait_take(2 * FRAME_PERIOD_DEFAULT);
    expect_word_zero_take();
    expect_that(last_take().drops <= 6, "at most the old minus the new latency of slots dropped");
    $display("TX_LATENCY 12 to 6 at a word-0 slot dropped %0d slots", last_take().drops);
    expected_takes++;
    run_frames(2);

    expect_that(takes() == expected_takes, $sformatf(
                "%0d latency takes, expected %0d", takes(), expected_takes));
    expect_that(env.event_predicted[0] == 0 && env.event_predicted[1] == 0,
                "no missing or unexpected word in the model");
    expect_that(env.tx_model.sof_errors == (last_take().drops > 0), $sformatf(
                "%0d misplaced sof in the model", env.tx_model.sof_errors));
    check_tx_against_model();
    $display("TX_LATENCY takes in cycles %p", env.tx_take_cycles);
    min_tx_words = 8 * FRAME_WORDS;
  endtask
endclass
