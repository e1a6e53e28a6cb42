// Reset in mid-traffic clears all state, and every port works in the first cycle after it
class reset_mid_traffic extends bdo_test_base;
  localparam int ROUNDS = 3;
  localparam int NOISE_WORDS = 2500;  // OOF for the whole register sweep after reset
  localparam logic [7:0] FIRST_GCC_BYTE = 8'hB7;
  localparam logic [FEC_CORR_W-1:0] FIRST_FEC_COUNT = 8'd77;
  localparam logic [31:0] SHORT_INTEGRATION = 32'h0010_0010;
  localparam logic [31:0] FIRST_RAM_WORD = 32'h3C5A_0F96;

  localparam reg_addr_t FTFL_CTRL = 16'h0110;
  localparam reg_addr_t APS_CTRL = 16'h0114;
  localparam reg_addr_t APS_TX_VALUE = 16'h0118;
  localparam reg_addr_t GCC_CTRL = 16'h011C;
  localparam reg_addr_t PT_STATUS = 16'h0308;
  localparam reg_addr_t FTFL_STATUS = 16'h030C;
  localparam reg_addr_t APS_STATUS = 16'h0320;  // + 4l
  localparam reg_addr_t GCC_STATUS = 16'h0340;  // + 4c
  localparam reg_addr_t DEFECT_STATUS = 16'h0400;  // + 4t
  localparam reg_addr_t ALIGN_STICKY = 16'h0500;
  localparam reg_addr_t ACTION_STICKY = 16'h0504;
  localparam reg_addr_t CHAN_STICKY = 16'h0508;
  localparam reg_addr_t MASK_OFFSET = 16'h0080;

  typedef struct {
    reg_addr_t   offset;
    logic [31:0] value;
  } expected_reg_t;

  expected_reg_t expected[$];
  reg_addr_t     dirty_words[$];
  bit            watch_quiet;
  bit            gcc_first_taken;
  longint        gcc_first_cycle;
  bit            line_tx_checked = 1;  // armed at each reset
  int            registers_checked;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 900_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
  endfunction

  // The word the clear walk reaches last: the last word of the deepest macro.
  // That is transmit FTFL bytes 252 to 255 in the default build (region 5 in
  // words 64 to 127 of the third register file), and transmit PSI bytes 252
  // to 255 in the SM/PM builds (region 4 in the 512x8 macro, or in words 64
  // to 127 of the one register file). No engine writes either word.
  function reg_addr_t last_walked_word();
    return env.cfg.ftfl ? 16'h1BFC : 16'h19FC;
  endfunction

  // STIMULUS
  task drive_errors();
    forever begin
      int sent = env.far_end.frames_sent;
      while (env.far_end.frames_sent == sent) env.wait_cycles(1);
      for (int t = 0; t < MAX_TRAILS; t++) env.far_end.bip_error[t] = 8'($urandom);
    end
  endtask

  // One byte on a GCC transmit stream, held until the block takes it
  task offer_gcc(input int channel, input logic [7:0] value, output longint taken);
    vif.gcc_tx[channel].valid = 1'b1;
    vif.gcc_tx[channel].data  = value;
    forever begin
      #0.1ns;
      if (vif.gcc_tx_ready[channel]) break;
      @(negedge vif.clk);
    end
    taken = env.cycle;
    @(negedge vif.clk);
    vif.gcc_tx[channel] = '0;
  endtask

  // Bytes until the transmit FIFO of GCC0 refuses one for 8 cycles
  task fill_gcc_tx();
    int refused = 0;
    int value = 8'h10;
    while (refused < 8) begin
      vif.gcc_tx[0].valid = 1'b1;
      vif.gcc_tx[0].data  = 8'(value);
      #0.1ns;
      if (vif.gcc_tx_ready[0]) begin
        value++;
        refused = 0;
      end else refused++;
      @(negedge vif.clk);
    end
    vif.gcc_tx[0] = '0;
  endtask

  // Every register and the RAM away from reset values before the reset
  task dirty_state();
    logic [31:0] value;
    for (int t = 0; t < num_trails(env.cfg); t++) begin
      env.ctrl.trail[t].mode = (t < 2) ? MODE_TERMINATE : MODE_MONITOR;
      env.ctrl.trail[t].tx_stat = STAT_LCK;
      env.tim_mask[t] = 3'b111;
      env.far_end.bdi[t] = 1'b1;
    end
    env.ctrl.persist.tti_persist = 4'd4;
    env.ctrl.persist.stat_persist = 4'd2;
    env.ctrl.persist.pt_persist = 4'd5;
    env.ctrl.tx.maint = MAINT_LCK;
    env.ctrl.tx.fec_pass = 1'b1;
    env.ctrl.tx.sm_iae = 1'b1;
    env.ctrl.chan.expected_pt = 8'h5A;
    env.set_integration(16, 16);
    if (env.cfg.ftfl) env.apb.write(FTFL_CTRL, 32'h0000_0501);
    if (env.cfg.aps) begin
      env.apb.write(APS_CTRL, 32'h0000_0531);
      env.apb.write(APS_TX_VALUE, 32'hC0DE_0001);
    end
    if (env.cfg.gcc) env.apb.write(GCC_CTRL, 32'h0000_C303);
    env.apb.write(ALIGN_STICKY + MASK_OFFSET, 32'hF);
    env.apb.write(ACTION_STICKY + MASK_OFFSET, 32'h3);
    env.apb.write(CHAN_STICKY + MASK_OFFSET, 32'h3);
    env.apb.write(REG_EVENT_STICKY + MASK_OFFSET, 32'h7);
    for (int t = 0; t < num_trails(env.cfg); t++)
      env.apb.write(REG_DEFECT_MASK + reg_addr_t'(4 * t), 32'hFF);
    foreach (dirty_words[i]) env.apb.write(dirty_words[i], 32'hA5C3_0000 | 32'(i + 1));

    // Traffic that fills the counters, the FEC counts and the GCC FIFOs
    wait_in_frame(8);
    env.fec_enable = 1;
    if (env.cfg.gcc) begin
      vif.gcc_rx_ready = '0;
      fill_gcc_tx();
    end
    env.wait_frames(6);
    env.strobes_requested++;
    env.wait_frames(2);
    env.fec_enable = 0;

    env.apb.read(REG_FEC_CORRECTED, value);
    expect_model(value != 0, "FEC_CORRECTED counted before the reset");
    env.apb.read(REG_NEAR_END_COUNT, value);
    expect_model(value != 0, "SM near-end count latched before the reset");
    env.apb.read(DEFECT_STATUS, value);
    expect_model(value[6], "SM dBDI declared before the reset");
    env.apb.read(PT_STATUS, value);
    expect_model(value[8], "dPLM declared before the reset");
    if (env.cfg.gcc) begin
      env.apb.read(GCC_STATUS, value);
      expect_model(value[15:0] != 0, "GCC0 receive overflow before the reset");
      expect_model(vif.gcc_rx[0].valid, "GCC0 receive byte waiting before the reset");
    end
    expect_model(vif.irq, "irq raised before the reset");
  endtask

  // RESET
  // Reset at a random point of the traffic, then the FEC event, the GCC byte
  // and one APB access in the first cycle after it
  task reset_in_traffic(input int round);
    logic [31:0] data;
    bit          slave_error;
    int unsigned clear = ram_clear_cycles(env.cfg);
    env.wait_cycles($urandom_range(FRAME_CYCLES, 1));
    fork
      drive_in_reset();
    join_none
    env.reset($urandom_range(6, 1));
    env.far_end.start($urandom_range(WORD_BYTES - 1) + WORD_BYTES * NOISE_WORDS);
    env.model.lof_frames = LOF_FRAMES_3MS;
    env.model.lom_frames = LOF_FRAMES_3MS;
    gcc_first_taken = 0;
    line_tx_checked = 0;
    watch_quiet = 1;
    env.wait_cycles(2);
    if (env.cycle != env.accept_from)
      env.fail($sformatf("test timing: cycle %0d is not the first after reset (%0d)", env.cycle,
                         env.accept_from));

    vif.fec_sideband.valid = 1'b1;
    vif.fec_sideband.corrected = FIRST_FEC_COUNT;
    vif.fec_sideband.uncorrectable = 1'b1;
    env.model.fec_event(FIRST_FEC_COUNT, 1'b1);
    if (env.cfg.gcc)
      fork
        begin
          offer_gcc(0, FIRST_GCC_BYTE, gcc_first_cycle);
          gcc_first_taken = 1;
        end
      join_none

    case (round)
      0: begin
        env.apb.transfer(1'b1, last_walked_word(), FIRST_RAM_WORD, data, slave_error);
        check_ram_wait("RAM-window write", 1'b1, slave_error, clear);
      end
      1: begin
        env.apb.transfer(1'b0, last_walked_word(), '0, data, slave_error);
        check_ram_wait("RAM-window read", 1'b0, slave_error, clear);
        if (data != '0)
          env.fail($sformatf("RAM-window read in the first cycle after reset returned %08h, written before the reset",
                             data));
      end
      default: begin
        env.apb.transfer(1'b1, REG_ALIGN_CTRL, SHORT_INTEGRATION, data, slave_error);
        env.model.lof_frames = 16;
        env.model.lom_frames = 16;
        if (slave_error || env.apb.last_wait_cycles != REGISTER_WAIT)
          env.fail($sformatf("ALIGN_CTRL write in the first cycle after reset: PSLVERR %0d, %0d wait cycles",
                             slave_error, env.apb.last_wait_cycles));
      end
    endcase
    $display("round %0d: first access after reset waited %0d cycles", round,
             env.apb.last_wait_cycles);
  endtask

  // FEC events and the strobe in every cycle of the reset and of the two
  // synchronizer cycles, none of which may count
  task drive_in_reset();
    while (env.cycle < env.accept_from) begin
      vif.fec_sideband.valid = 1'b1;
      vif.fec_sideband.corrected = '1;
      vif.fec_sideband.uncorrectable = 1'b1;
      vif.one_second = 1'b1;
      @(negedge vif.clk);
      #0;
    end
  endtask

  // A RAM-window access waits for the whole clear walk
  function void check_ram_wait(input string what, input bit write, input bit slave_error,
                               input int unsigned clear);
    int unsigned waited = env.apb.last_wait_cycles;
    if (slave_error)
      env.fail($sformatf("%s in the first cycle after reset returned PSLVERR", what));
    if (waited + 2 < clear || waited > ram_window_done_after_reset(env.cfg, write))
      env.fail($sformatf("%s in the first cycle after reset waited %0d cycles, clear walk %0d",
                         what, waited, clear));
  endfunction

  // CHECKS
  // irq and the GCC receive streams stay quiet until the line returns
  task watch_ports();
    forever begin
      env.wait_cycles(1);
      if (!watch_quiet || env.cycle < env.accept_from) continue;
      if (vif.irq !== 1'b0) env.fail("irq high after reset with every mask at its reset value");
      for (int c = 0; c < GCC_CHANNELS; c++)
        if (vif.gcc_rx[c].valid !== 1'b0)
          env.fail($sformatf("gcc_rx[%0d] offers a byte after reset with no frame received", c));
    end
  endtask

  // The GCC0 bytes of the first transmit frame after reset: the byte taken in
  // the first cycle, then the idle byte, never a byte from before the reset
  task watch_line_tx();
    forever begin
      env.wait_cycles(1);
      if (line_tx_checked || env.cycle < env.accept_from || !env.cfg.gcc) continue;
      if (vif.line_tx.valid && vif.line_tx.sof) begin
        logic [7:0] first = descrambled(vif.line_tx.data, COL_GCC0 - 1);
        logic [7:0] second = descrambled(vif.line_tx.data, COL_GCC0);
        line_tx_checked = 1;
        if (first != FIRST_GCC_BYTE || second != 8'h00)
          env.fail($sformatf("first GCC0 bytes after reset %02h %02h, expected %02h and the idle byte 00",
                             first, second, FIRST_GCC_BYTE));
      end
    end
  endtask

  // Lane of word 0 of a transmit frame, without the keystream
  function logic [7:0] descrambled(input word_t data, input int lane);
    return lane_of(data, lane) ^ bdo_keystream::at(lane);
  endfunction

  function void add_expected(input reg_addr_t offset, input logic [31:0] value);
    expected.push_back('{offset: offset, value: value});
  endfunction

  function void build_expected(input int round);
    int n = num_trails(env.cfg);
    expected.delete();
    add_expected(REG_ID, ID_VALUE);
    add_expected(REG_BUILD, {25'h0, env.cfg.gcc, env.cfg.aps, env.cfg.ftfl, 1'b0,
                             env.cfg.tcm_levels});
    add_expected(REG_ALIGN_CTRL, (round == 2) ? SHORT_INTEGRATION : 32'h0A0A_0A0A);
    add_expected(REG_PERSIST_CTRL, 32'h0000_0333);
    add_expected(REG_TX_CTRL, 32'h0);
    add_expected(REG_PT_CTRL, 32'h7);
    if (env.cfg.ftfl) add_expected(FTFL_CTRL, 32'h300);
    if (env.cfg.aps) begin
      add_expected(APS_CTRL, 32'h300);
      add_expected(APS_TX_VALUE, 32'h0);
    end
    if (env.cfg.gcc) add_expected(GCC_CTRL, 32'h0);
    for (int t = 0; t < n; t++) begin
      add_expected(REG_TRAIL_CTRL + reg_addr_t'(4 * t), 32'h1000);
      add_expected(REG_TIM_MASK + reg_addr_t'(4 * t), 32'h0);
      add_expected(DEFECT_STATUS + reg_addr_t'(4 * t), 32'h0);
      add_expected(REG_DEFECT_STICKY + reg_addr_t'(4 * t), 32'h0);
      add_expected(REG_DEFECT_MASK + reg_addr_t'(4 * t), 32'h0);
      add_expected(REG_NEAR_END_COUNT + reg_addr_t'(8 * t), 32'h0);
      add_expected(REG_FAR_END_COUNT + reg_addr_t'(8 * t), 32'h0);
    end
    // OOF and OOM are high when reset ends, so their sticky bits set at once
    add_expected(REG_ALIGN_STATUS, 32'h5);
    add_expected(REG_ACTION_STATUS, 32'h0);
    add_expected(PT_STATUS, 32'h7);
    if (env.cfg.ftfl) add_expected(FTFL_STATUS, 32'h0);
    if (env.cfg.aps)
      for (int l = 0; l < 8; l++) add_expected(APS_STATUS + reg_addr_t'(4 * l), 32'h0);
    if (env.cfg.gcc)
      for (int c = 0; c < GCC_CHANNELS; c++) add_expected(GCC_STATUS + reg_addr_t'(4 * c), 32'h0);
    add_expected(ALIGN_STICKY, 32'h5);
    add_expected(ACTION_STICKY, 32'h0);
    add_expected(CHAN_STICKY, 32'h0);
    add_expected(REG_EVENT_STICKY, 32'h0);
    add_expected(ALIGN_STICKY + MASK_OFFSET, 32'h0);
    add_expected(ACTION_STICKY + MASK_OFFSET, 32'h0);
    add_expected(CHAN_STICKY + MASK_OFFSET, 32'h0);
    add_expected(REG_EVENT_STICKY + MASK_OFFSET, 32'h0);
    add_expected(REG_IRQ_SUMMARY, 32'h0);
    add_expected(REG_FEC_CORRECTED, 32'h0);
    add_expected(REG_FEC_UNCORRECTABLE, 32'h0);
  endfunction

  task check_reset_state(input int round);
    build_expected(round);
    foreach (expected[i]) begin
      logic [31:0] data;
      env.apb.read(expected[i].offset, data);
      registers_checked++;
      if (data != expected[i].value)
        env.fail($sformatf("round %0d: register 0x%04h reads %08h after reset, expected %08h",
                           round, expected[i].offset, data, expected[i].value));
    end
    foreach (dirty_words[i]) begin
      logic [31:0] data;
      logic [31:0] value = 32'h0;
      if (round == 0 && dirty_words[i] == last_walked_word()) value = FIRST_RAM_WORD;
      env.apb.read(dirty_words[i], data);
      if (data != value)
        env.fail($sformatf("round %0d: RAM word 0x%04h reads %08h after reset, expected %08h",
                           round, dirty_words[i], data, value));
    end
    expect_model(env.model.oof, "the line still carries noise after the register sweep");
    if (env.cfg.gcc && !gcc_first_taken)
      env.fail("GCC0 byte offered in the first cycle after reset was not taken");
  endtask

  // The line returns, the transmitter starts and the FEC event of the first
  // cycle is latched
  task resume(input int round);
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    int          latches = env.fec_history.size();
    watch_quiet = 0;
    vif.gcc_rx_ready = '1;
    env.ctrl = env.default_ctrl();
    foreach (env.tim_mask[t]) env.tim_mask[t] = 3'b000;
    env.set_integration(16, 16);
    wait_in_frame(NOISE_WORDS / FRAME_WORDS + 10);
    env.wait_frames(2);
    env.strobes_requested++;
    while (env.fec_history.size() == latches) env.wait_cycles(1);
    env.wait_frames(1);
    env.apb.read(REG_FEC_CORRECTED, corrected);
    env.apb.read(REG_FEC_UNCORRECTABLE, uncorrectable);
    if (corrected != 32'(FIRST_FEC_COUNT) || uncorrectable != 32'd1 ||
        corrected != env.fec_history[latches].corrected)
      env.fail($sformatf("round %0d: FEC counts %0d and %0d latched after reset, expected %0d and 1 from the first cycle",
                         round, corrected, uncorrectable, FIRST_FEC_COUNT));
    if (env.cfg.gcc && !line_tx_checked) env.fail("no transmit frame after reset");
    if (env.cfg.gcc && gcc_first_cycle - env.accept_from != 1)
      env.fail($sformatf("round %0d: GCC0 byte taken %0d cycles after reset, expected in cycle 1",
                         round, gcc_first_cycle - env.accept_from));
    $display("round %0d: GCC0 byte taken %0d cycles after reset", round,
             env.cfg.gcc ? gcc_first_cycle - env.accept_from : -1);
  endtask

  virtual task body();
    for (int region = 0; region < RAM_MACROS_MAX; region++)
      if (ram_macro_present(env.cfg, region)) begin
        dirty_words.push_back(REG_RAM_WINDOW + reg_addr_t'(512 * region + 16'h0C0));
        dirty_words.push_back(REG_RAM_WINDOW + reg_addr_t'(512 * region + 16'h1FC));
      end
    // dPLM raises client signal fail, which the receive model does not predict
    env.model.check_signal_fail_clear = 0;
    fork
      drive_errors();
      watch_ports();
      watch_line_tx();
    join_none
    for (int round = 0; round < ROUNDS; round++) begin
      dirty_state();
      reset_in_traffic(round);
      check_reset_state(round);
      resume(round);
    end
    $display("%0d registers and %0d RAM words checked after %0d resets", registers_checked,
             ROUNDS * dirty_words.size(), ROUNDS);
  endtask
endclass
