// FRAME_CTRL writes that would leave PERIOD at 0, and the period tick around them

// Cycles of the period tick and of the stop ticks of every physical lane
class period_tick_probe extends bdo_otl_observer;
  virtual bdo_otl_tb_if vif;
  longint               ticks     [$];
  longint               stops     [PHY_LANES][$];

  function new(input virtual bdo_otl_tb_if vif);
    this.vif = vif;
  endfunction

  virtual function void sample(input longint cycle);
    if (vif.period_tick) ticks.push_back(cycle);
    for (int p = 0; p < PHY_LANES; p++) if (vif.stop_tick[p]) stops[p].push_back(cycle);
  endfunction

  virtual function void reset(input longint cycle);
    ticks.delete();
    for (int p = 0; p < PHY_LANES; p++) stops[p].delete();
  endfunction
endclass

class alarm_frame_ctrl extends alarm_base;
  localparam logic [31:0] PERIOD_MASK = 32'h0000_03FF;

  period_tick_probe ticks;
  logic      [31:0] frame_ctrl = 32'h0000_01D3;  // as the register must hold it
  int               refused;
  int               accepted;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 600_000;
    ticks = new(vif);
    env.observers.push_back(ticks);
  endfunction

  function logic [31:0] after_strobes(input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] value = frame_ctrl;
    for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    return value & PERIOD_MASK;
  endfunction

  // One write: refused with PSLVERR when PERIOD would be 0, otherwise taken
  task write_frame_ctrl(input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] result = after_strobes(data, strobe);
    bit          refuse = result == '0;
    logic [31:0] read_data;
    bit          error;
    env.apb.transfer(1'b1, OTL_REG_FRAME_CTRL, data, strobe, read_data, error);
    if (error != refuse)
      env.fail($sformatf("write of %08h with pstrb %b to FRAME_CTRL %08h: PSLVERR %0d, expected %0d",
                         data, strobe, frame_ctrl, error, refuse));
    if (read_data != '0)
      env.fail($sformatf("write of %08h with pstrb %b to FRAME_CTRL returned prdata %08h", data,
                         strobe, read_data));
    if (env.apb.last_wait_cycles != OTL_REGISTER_WAIT)
      env.fail($sformatf("write to FRAME_CTRL waited %0d cycles, the bound is %0d",
                         env.apb.last_wait_cycles, OTL_REGISTER_WAIT));
    if (refuse) refused++;
    else begin
      accepted++;
      frame_ctrl = result;
    end
    check_frame_ctrl($sformatf("after a write of %08h with pstrb %b", data, strobe));
  endtask

  task check_frame_ctrl(input string when);
    logic [31:0] value;
    read_reg(OTL_REG_FRAME_CTRL, value);
    if (value !== frame_ctrl)
      env.fail($sformatf("FRAME_CTRL reads %08h %s, expected %08h", value, when, frame_ctrl));
  endtask

  // The other configuration registers as programmed
  task check_other_ctrl();
    logic [31:0] value;
    read_reg(OTL_REG_LANE_CTRL, value);
    if (value !== {4'h0, env.ctrl.lor_periods, 4'h0, env.ctrl.lof_periods})
      env.fail($sformatf("LANE_CTRL reads %08h after refused FRAME_CTRL writes", value));
    read_reg(OTL_REG_ALIGN_CTRL, value);
    if (value !== {8'h0, env.ctrl.high_skew_words, 4'h0, env.ctrl.lol_periods})
      env.fail($sformatf("ALIGN_CTRL reads %08h after refused FRAME_CTRL writes", value));
    read_reg(OTL_REG_LLM_CTRL, value);
    if (value !== {30'h0, env.ctrl.llm_insert, env.ctrl.llm_restore})
      env.fail($sformatf("LLM_CTRL reads %08h after refused FRAME_CTRL writes", value));
    read_reg(OTL_REG_TX_CTRL, value);
    if (value !== {26'h0, env.ctrl.tx_latency})
      env.fail($sformatf("TX_CTRL reads %08h after refused FRAME_CTRL writes", value));
  endtask

  // Recorded ticks: the period tick, or the stop tick of physical lane `source`
  function void recorded(input int source, output longint cycles[$]);
    if (source < 0) cycles = ticks.ticks;
    else cycles = ticks.stops[source];
  endfunction

  function longint last_before(input int source, input longint cycle);
    longint cycles[$];
    longint last = cycle;
    recorded(source, cycles);
    foreach (cycles[i]) if (cycles[i] < cycle) last = cycles[i];
    return last;
  endfunction

  // The first `count` intervals from the tick at or after `from`, each `period` cycles
  task check_intervals(input int source, input longint from, input longint period,
                       input int count);
    string  what = source < 0 ? "period_tick" : $sformatf("stop_tick of physical lane %0d", source);
    longint limit = env.cycle + longint'(count + 2) * period + 2048;
    longint cycles[$];
    int     first = -1;
    while (1) begin
      recorded(source, cycles);
      first = -1;
      foreach (cycles[i]) if (first < 0 && cycles[i] >= from) first = i;
      if (first >= 0 && cycles.size() - first > count) break;
      env.wait_cycles(1);
      if (env.cycle > limit)
        env.fail($sformatf("%0d %s intervals from cycle %0d not seen by cycle %0d", count, what,
                           from, env.cycle));
    end
    for (int i = first + 1; i <= first + count; i++)
      if (cycles[i] - cycles[i-1] != period)
        env.fail($sformatf("%s at cycle %0d, %0d cycles after the one before, expected %0d", what,
                           cycles[i], cycles[i] - cycles[i-1], period));
  endtask

  // The first tick after a new PERIOD may come at any count, and the next ones at PERIOD
  task check_new_period();
    longint from = env.cycle;
    longint cycles[$];
    while (1) begin
      recorded(-1, cycles);
      if (cycles.size() > 0 && cycles[$] >= from) break;
      env.wait_cycles(1);
      if (env.cycle > from + 2048) env.fail("no period_tick in 2,048 cycles after a PERIOD write");
    end
    check_intervals(-1, cycles[$], longint'(frame_ctrl), 3);
  endtask

  virtual task body();
    longint from;
    longint stop_period;
    int     stopped = $urandom_range(PHY_LANES - 1);
    env.far_end.random_map();
    short_integration();
    wait_model_aligned(8);
    check_frame_ctrl("after reset");

    // PERIOD at its reset value, with the checker holding the ticks to the model's
    from = last_before(-1, env.cycle);
    write_frame_ctrl(32'h0000_0000, 4'hF);
    write_frame_ctrl(32'hFFFF_FC00, 4'hF);
    write_frame_ctrl(32'h0000_0000, 4'b0011);
    write_frame_ctrl(32'hABCD_0000, 4'b0111);
    write_frame_ctrl(32'h0000_0000, 4'b0000);
    write_frame_ctrl(32'h0000_0000, 4'b1100);
    write_frame_ctrl(32'h0000_0000, 4'b0100);
    check_other_ctrl();
    check_status_registers();
    check_intervals(-1, from, longint'(frame_ctrl), 4);
    if (alarms.ticks_checked == 0) env.fail("no period_tick held against the model");

    // New values move the tick away from the model's, so the checker stops here
    alarms.checking = 0;
    write_frame_ctrl(32'h0000_0100, 4'hF);
    check_new_period();
    from = last_before(-1, env.cycle);
    write_frame_ctrl(32'h0000_0000, 4'b0010);
    write_frame_ctrl(32'hFFFF_FC00, 4'b1110);
    write_frame_ctrl(32'h0000_0000, 4'b0001);
    check_intervals(-1, from, longint'(frame_ctrl), 4);
    write_frame_ctrl(32'h0000_00D3, 4'hF);
    check_new_period();
    from = last_before(-1, env.cycle);
    write_frame_ctrl(32'h0000_0000, 4'b0001);
    write_frame_ctrl(32'h0000_0000, 4'b1101);
    check_intervals(-1, from, longint'(frame_ctrl), 4);
    write_frame_ctrl(32'h0000_0200, 4'b0010);
    check_new_period();

    // Stopped-lane periods of 20 frame periods, across a refused write
    write_frame_ctrl(32'h0000_0032, 4'hF);
    check_new_period();
    stop_period = LANE_FRAME_FRAMES * longint'(frame_ctrl);
    env.far_end.stop(stopped);
    check_intervals(stopped, env.cycle, stop_period, 2);
    from = last_before(stopped, env.cycle);
    write_frame_ctrl(32'h0000_0000, 4'hF);
    check_intervals(stopped, from, stop_period, 2);
    check_intervals(-1, from, longint'(frame_ctrl), 2 * LANE_FRAME_FRAMES);
    env.far_end.resume(stopped);
    $display("FRAME_CTRL: %0d writes refused, %0d taken, last PERIOD %0d", refused, accepted,
             frame_ctrl);

    // A new reset brings back the reset value
    restart(8);
    frame_ctrl = 32'h0000_01D3;
    check_frame_ctrl("after a new reset");
    short_integration();
    wait_model_aligned(8);
    env.wait_frames(2);
    check_status_registers();
  endtask
endclass
