// Reset of the block alone in mid-traffic, then traffic on every input port
// and one APB access in the first cycle after it
class alarm_reset extends alarm_base;
  localparam int ROUNDS = 3;
  localparam longint COUNTER_READ_DONE = 66;  // cycle in which a counter read from cycle 0 completes
  localparam logic [31:0] SHORT_LANE_CTRL = 32'h0028_0028;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 1_500_000;
  endfunction

  // Counters, sticky bits, masks and configuration away from their reset values
  task dirty_state();
    logic [ 7:0] masks                                [$];
    logic [31:0] value;
    int          lane = $urandom_range(OTL_LANES - 1);
    set_lane_mask(6'h3F);
    set_block_mask(32'h0001_070F);
    set_high_skew(200);
    for (int i = 0; i < 3; i++) masks.push_back(8'h10);
    corrupt_lane_frames(lane, 3, masks);
    wait_lane_frames(5);
    strobe_and_check();
    read_reg(otl_position_reg(OTL_REG_FAS_COUNT, env.far_end.position_of(lane)), value);
    expect_model(value == 3, "FAS errors counted before the reset");
    expect_model(vif.irq, "irq high before the reset");
  endtask

  task check_after_reset(input int round);
    logic [31:0] value;
    read_reg(OTL_REG_LANE_CTRL, value);
    if (value != (round == 2 ? SHORT_LANE_CTRL : 32'h0A0A_0A0A))
      env.fail($sformatf("LANE_CTRL reads %08h after the reset", value));
    read_reg(OTL_REG_ALIGN_CTRL, value);
    if (value != 32'h003F_0A0A) env.fail($sformatf("ALIGN_CTRL reads %08h after the reset", value));
    read_reg(OTL_REG_LANE_MASK, value);
    if (value != 32'h0) env.fail($sformatf("LANE_MASK reads %08h after the reset", value));
    read_reg(OTL_REG_BLOCK_MASK, value);
    if (value != 32'h0) env.fail($sformatf("BLOCK_MASK reads %08h after the reset", value));
    for (int p = 0; p < OTL_LANES; p++) begin
      read_reg(otl_position_reg(OTL_REG_FAS_COUNT, p), value);
      if (value != 32'h0)
        env.fail($sformatf("FAS_COUNT of position %0d reads %0d after the reset", p, value));
    end
    expect_model(
        alarms.latch_cycles.size() == 1 &&
                 alarms.latch_cycles[0] == env.accept_from + COUNTER_WALK_CYCLES,
        "the strobe of cycle 0 latches in the first cycle after the walk");
    check_status_registers();
  endtask

  task reset_in_traffic(input int round);
    logic [31:0] data;
    bit          error;
    int          p = $urandom_range(OTL_LANES - 1);
    env.wait_cycles($urandom_range(FRAME_PERIOD_DEFAULT, 1));
    $display("cycle %0d: reset, round %0d", env.cycle, round);
    env.reset($urandom_range(6, 1));
    env.far_end.start($urandom_range(4 * FRAME_LANE_WORDS));
    env.start_tx_source();

    // Every lane, a slot with its word (TX_LATENCY resets to 0) and a strobe in cycle 0
    for (int phy = 0; phy < PHY_LANES; phy++) env.far_end.gap[phy].credit = 3.0;
    env.slot_gap.credit = 3.0;
    env.tx_slots = 1;
    env.strobes_requested = 1;
    env.wait_cycles(1);
    if (env.cycle != env.accept_from - 1)
      env.fail(
          $sformatf(
          "test timing: cycle %0d is not the last before cycle 0 (%0d)", env.cycle, env.accept_from
          ));

    // Setup phase now, access phase in cycle 0
    fork
      begin
        env.wait_cycles(1);
        expect_model(
            vif.lane_rx[0].valid && vif.lane_rx[1].valid && vif.lane_rx[2].valid &&
                     vif.lane_rx[3].valid && vif.lane_tx_slot && vif.otu_tx.valid &&
                     vif.one_second,
            "every input port active in cycle 0");
      end
    join_none
    case (round)
      0: begin
        env.apb.transfer(1'b0, otl_position_reg(OTL_REG_FAS_COUNT, p), '0, 4'h0, data, error);
        if (error || data != '0 || env.apb.last_wait_cycles != COUNTER_READ_DONE)
          env.fail($sformatf(
                   "counter read from cycle 0: PSLVERR %0d, %08h, done in cycle %0d, expected %0d",
                   error,
                   data,
                   env.apb.last_wait_cycles,
                   COUNTER_READ_DONE
                   ));
      end
      1: begin
        env.apb.transfer(1'b0, otl_position_reg(OTL_REG_LANE_STICKY, p), '0, 4'h0, data, error);
        if (error || data != 32'h5 || env.apb.last_wait_cycles != OTL_REGISTER_WAIT)
          env.fail($sformatf(
                   "LANE_STICKY read from cycle 0: PSLVERR %0d, %08h, %0d waits",
                   error,
                   data,
                   env.apb.last_wait_cycles
                   ));
      end
      default: begin
        env.apb.transfer(1'b1, OTL_REG_LANE_CTRL, SHORT_LANE_CTRL, 4'hF, data, error);
        model.lof_periods = short_periods;
        model.lor_periods = short_periods;
        env.ctrl.lof_periods = integration_t'(short_periods);
        env.ctrl.lor_periods = integration_t'(short_periods);
        if (error || env.apb.last_wait_cycles != OTL_REGISTER_WAIT)
          env.fail($sformatf(
                   "LANE_CTRL write from cycle 0: PSLVERR %0d, %0d waits",
                   error,
                   env.apb.last_wait_cycles
                   ));
      end
    endcase
    env.tx_slots = 0;
    env.wait_cycles(100);
    check_after_reset(round);
  endtask

  virtual task body();
    env.far_end.random_map();
    short_integration();
    start_slots();
    wait_model_aligned(6);
    for (int round = 0; round < ROUNDS; round++) begin
      dirty_state();
      reset_in_traffic(round);

      // The slots of cycle 0 ran at the reset latency of 0, and the default is written now
      short_integration();
      start_slots();
      wait_model_aligned(8);
      env.wait_frames(2 * short_periods);
      strobe_and_check();
      check_status_registers();
    end
  endtask
endclass
