// irq and IRQ_SUMMARY cycle by cycle against lane alarm edges, clears and mask writes
class alarm_irq extends alarm_base;
  bit irq_seen[longint];

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 600_000;
  endfunction

  task record_irq();
    forever begin
      @(negedge vif.clk);
      #0;
      irq_seen[env.cycle] = vif.irq;
    end
  endtask

  function bit irq_at(input longint cycle);
    if (!irq_seen.exists(cycle)) env.fail($sformatf("irq not recorded at cycle %0d", cycle));
    return irq_seen[cycle];
  endfunction

  // irq rises two cycles after the status change that sets an enabled sticky bit
  task expect_rise_after_status(input int p, input bit value);
    longint changed;
    longint limit = env.cycle + 40 * LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;
    while (vif.lane_status[p].oomfas !== value) begin
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("OOMFAS of position %0d never went to %0d", p, value));
    end
    changed = env.cycle;
    env.wait_cycles(3);
    if (irq_at(changed) || irq_at(changed + 1) || !irq_at(changed + 2))
      env.fail($sformatf(
               "OOMFAS of position %0d to %0d at cycle %0d: irq %0d, %0d, %0d in the three cycles from it, expected 0, 0, 1",
               p,
               value,
               changed,
               irq_at(
                   changed
               ),
               irq_at(
                   changed + 1
               ),
               irq_at(
                   changed + 2
               )
               ));
  endtask

  // irq falls in the cycle after the PREADY of the write that clears or disables the last bit
  task expect_fall_after_write(input string what);
    longint ready = env.cycle - 1;
    env.wait_cycles(1);
    if (!irq_at(ready) || irq_at(ready + 1))
      env.fail($sformatf(
               "%s: irq %0d in the PREADY cycle and %0d in the next, expected 1 then 0",
               what,
               irq_at(
                   ready
               ),
               irq_at(
                   ready + 1
               )
               ));
  endtask

  virtual task body();
    int            lane = $urandom_range(OTL_LANES - 1);
    int            p;
    logic   [31:0] value;
    logic   [ 7:0] masks                                [$];
    longint        start;
    fork
      record_irq();
    join_none
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(6);
    env.wait_frames(2 * short_periods);
    wait_settled();
    p = env.far_end.position_of(lane);
    for (int q = 0; q < OTL_LANES; q++) clear_lane_sticky(q, 6'h3F);
    clear_block_sticky(32'hFFFF_FFFF);
    env.wait_cycles(2);
    if (vif.irq) env.fail("irq high with every sticky bit clear");
    set_lane_mask(6'h20);
    set_block_mask(32'h0001_0000);

    // OOMFAS rises, is cleared while it holds, falls, and is disabled by the mask
    alternating(6, masks);
    corrupt_lane_frames(lane, FAS_MFAS_BYTE, masks);
    expect_rise_after_status(p, 1);
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if (value != 32'(1 << p))
      env.fail($sformatf("IRQ_SUMMARY reads %08h with OOMFAS of position %0d", value, p));
    clear_lane_sticky(p, 6'h20);
    expect_fall_after_write("OOMFAS sticky cleared");
    expect_rise_after_status(p, 0);
    set_lane_mask(6'h00);
    expect_fall_after_write("LANE_MASK cleared");

    // A mask that enables a bit already set, then its clear
    start = env.cycle;
    set_lane_mask(6'h20);
    while (!vif.irq) begin
      env.wait_cycles(1);
      if (env.cycle > start + 12) env.fail("irq did not rise after LANE_MASK enabled a set bit");
    end
    $display("irq rose %0d cycles after the LANE_MASK write began", env.cycle - start);
    clear_lane_sticky(p, 6'h20);
    expect_fall_after_write("OOMFAS sticky cleared after the mask write");

    // COUNTERS_LATCHED
    strobe(0);
    start = alarms.latch_cycles[$];
    while (!vif.irq) begin
      env.wait_cycles(1);
      if (env.cycle > start + 6) env.fail("irq did not rise after a counter latch");
    end
    $display("irq rose %0d cycles after the latch cycle", env.cycle - start);
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if (value != 32'h0100_0000) env.fail($sformatf("IRQ_SUMMARY reads %08h after a latch", value));
    clear_block_sticky(32'h0001_0000);
    expect_fall_after_write("COUNTERS_LATCHED cleared");
    check_status_registers();
  endtask
endclass
