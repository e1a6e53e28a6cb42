// Every register and RAM region: reset values, masks, PSLVERR and RAM collisions
typedef enum int {
  TX_REG_RW,
  TX_REG_RO,
  TX_REG_W1C
} tx_reg_access_e;

typedef struct {
  string                  name;
  reg_addr_t              offset;
  tx_reg_access_e access;
  bit                     present;
  bit                     check_reset;
  logic [31:0]            reset;
  logic [31:0]            mask;         // writable bits of RW registers
  logic [31:0]            loose;        // bits whose read-back is not checked
  bit                     counter;
  logic [31:0]            keep;         // bits always written as one
} tx_reg_t;

class tx_apb_map extends tx_test_base;
  tx_reg_t regs     [$];
  int      accesses;

  function new(input string name, input virtual bdo_tb_if vif, input bdo_cfg_t cfg);
    super.new(name, vif, cfg);
    min_frames_checked = 8;
  endfunction

  function void add(input string name, input int offset, input tx_reg_access_e access,
                    input bit present, input bit check_reset, input logic [31:0] reset,
                    input logic [31:0] mask = 32'h0, input logic [31:0] loose = 32'h0,
                    input bit counter = 0, input logic [31:0] keep = 32'h0);
    regs.push_back('{name: name, offset: reg_addr_t'(offset), access : access, present: present,
                   check_reset: check_reset, reset: reset, mask: mask, loose: loose,
                   counter: counter, keep: keep});
  endfunction

  function void build_map();
    bdo_cfg_t c = env.cfg;
    int n = num_trails(c);
    logic [31:0] tcm_bits = 32'((1 << c.tcm_levels) - 1) << 8;
    logic [31:0] chan_bits = 32'h3 | (c.ftfl ? 32'h4 : 0) | (c.aps ? 32'hFF00 : 0) |
                             (c.gcc ? 32'h0077_0000 : 0);
    add("ID", 16'h0000, TX_REG_RO, 1, 1, ID_VALUE);
    add("BUILD", 16'h0004, TX_REG_RO, 1, 1, {25'h0, c.gcc, c.aps, c.ftfl, 1'b0, c.tcm_levels});
    // The integration counts keep bit 11 set, so that the noise on the line
    // cannot reach dLOF while a test value is held
    add("ALIGN_CTRL", 16'h0100, TX_REG_RW, 1, 1, 32'h0A0A_0A0A, 32'h0FFF_0FFF, 0, 0, 32'h0800_0800);
    add("PERSIST_CTRL", 16'h0104, TX_REG_RW, 1, 1, 32'h0000_0333, 32'h0000_0FFF);
    add("TX_CTRL", 16'h0108, TX_REG_RW, 1, 1, 32'h0, 32'h0000_113F);
    add("PT_CTRL", 16'h010C, TX_REG_RW, 1, 1, 32'h7, 32'h0000_00FF);
    add("FTFL_CTRL", 16'h0110, TX_REG_RW, c.ftfl, 1, 32'h300, 32'h0000_0F01);
    add("APS_CTRL", 16'h0114, TX_REG_RW, c.aps, 1, 32'h300, 32'h0000_0F71);
    add("APS_TX_VALUE", 16'h0118, TX_REG_RW, c.aps, 1, 32'h0, 32'hFFFF_FFFF);
    add("GCC_CTRL", 16'h011C, TX_REG_RW, c.gcc, 1, 32'h0, 32'h0000_FF03);
    for (int t = 0; t < MAX_TRAILS; t++)
    add($sformatf("TRAIL_CTRL%0d", t), 16'h0200 + 4 * t, TX_REG_RW, t < n, 1, 32'h1000,
        32'h0000_7103);
    for (int t = 0; t < MAX_TRAILS; t++)
    add($sformatf("TIM_MASK%0d", t), 16'h0240 + 4 * t, TX_REG_RW, t < n, 1, 0, 32'h0000_0007);
    add("ALIGN_STATUS", 16'h0300, TX_REG_RO, 1, 0, 0);
    add("ACTION_STATUS", 16'h0304, TX_REG_RO, 1, 0, 0);
    add("PT_STATUS", 16'h0308, TX_REG_RO, 1, 1, 32'h7);
    add("FTFL_STATUS", 16'h030C, TX_REG_RO, c.ftfl, 1, 0);
    add("TX_STATUS", 16'h0310, TX_REG_RO, 1, 1, 0);
    for (int l = 0; l < 8; l++)
    add($sformatf("APS_STATUS%0d", l), 16'h0320 + 4 * l, TX_REG_RO, c.aps, 1, 0);
    for (int ch = 0; ch < 3; ch++)
    add($sformatf("GCC_STATUS%0d", ch), 16'h0340 + 4 * ch, TX_REG_RO, c.gcc, 1, 0);
    for (int t = 0; t < MAX_TRAILS; t++)
    add($sformatf("DEFECT_STATUS%0d", t), 16'h0400 + 4 * t, TX_REG_RO, t < n, 1, 0);
    add("ALIGN_STICKY", 16'h0500, TX_REG_W1C, 1, 0, 0);
    add("ACTION_STICKY", 16'h0504, TX_REG_W1C, 1, 0, 0);
    add("CHAN_STICKY", 16'h0508, TX_REG_W1C, 1, 0, 0);
    add("EVENT_STICKY", 16'h050C, TX_REG_W1C, 1, 1, 0);
    for (int t = 0; t < MAX_TRAILS; t++)
    add($sformatf("DEFECT_STICKY%0d", t), 16'h0540 + 4 * t, TX_REG_W1C, t < n, 1, 0);
    add("ALIGN_MASK", 16'h0580, TX_REG_RW, 1, 1, 0, 32'hF);
    add("ACTION_MASK", 16'h0584, TX_REG_RW, 1, 1, 0, 32'h3 | tcm_bits);
    add("CHAN_MASK", 16'h0588, TX_REG_RW, 1, 1, 0, chan_bits);
    add("EVENT_MASK", 16'h058C, TX_REG_RW, 1, 1, 0, 32'hF);
    // Defect bits of another level may or may not be stored, so only the
    // level's own bits are compared
    for (int t = 0; t < MAX_TRAILS; t++) begin
      logic [7:0] own = (t == 0) ? 8'hF0 : (t == 1) ? 8'hCE : 8'hFF;
      add($sformatf("DEFECT_MASK%0d", t), 16'h05C0 + 4 * t, TX_REG_RW, t < n, 1, 0, {24'h0, own},
          {24'h0, ~own});
    end
    add("IRQ_SUMMARY", 16'h0600, TX_REG_RO, 1, 1, 0);
    add("FEC_CORRECTED", 16'h0700, TX_REG_RO, 1, 1, 0);
    add("FEC_UNCORRECTABLE", 16'h0704, TX_REG_RO, 1, 1, 0);
    for (int t = 0; t < MAX_TRAILS; t++) begin
      add($sformatf("NEAR_END_COUNT%0d", t), 16'h0800 + 8 * t, TX_REG_RO, t < n, 1, 0, 0, 0, 1);
      add($sformatf("FAR_END_COUNT%0d", t), 16'h0804 + 8 * t, TX_REG_RO, t < n, 1, 0, 0, 0, 1);
    end
  endfunction

  // APB transfer with byte strobes, access phase until PREADY
  task access (input bit write, input reg_addr_t address, input logic [31:0] data,
               input logic [3:0] strobe, output logic [31:0] read_data, output bit slave_error,
               output int wait_cycles);
    apb_req_t request = '0;
    request.psel = 1'b1;
    request.pwrite = write;
    request.paddr = address;
    request.pwdata = write ? data : '0;
    request.pstrb = write ? strobe : 4'h0;
    request.pprot = 3'($urandom);
    vif.apb_req = request;
    @(negedge vif.clk);
    request.penable = 1'b1;
    vif.apb_req = request;
    wait_cycles = 0;
    while (1) begin
      #0.5ns;
      if (vif.apb_rsp.pready) break;
      wait_cycles++;
      if (wait_cycles > 2000) env.fail($sformatf("no PREADY for 0x%04h", address));
      @(negedge vif.clk);
    end
    read_data   = vif.apb_rsp.prdata;
    slave_error = vif.apb_rsp.pslverr;
    @(negedge vif.clk);
    vif.apb_req = '0;
    accesses++;
    if (slave_error && read_data != 0)
      env.fail($sformatf("PSLVERR at 0x%04h with prdata %08h", address, read_data));
  endtask

  task expect_access(input bit write, input reg_addr_t address, input logic [31:0] data,
                     input logic [3:0] strobe, input bit error, output logic [31:0] read_data,
                     input string what);
    bit slave_error;
    int wait_cycles;
    access (write, address, data, strobe, read_data, slave_error, wait_cycles);
    if (slave_error != error)
      env.fail($sformatf(
               "%s %s at 0x%04h: PSLVERR %0d, expected %0d",
               what,
               write ? "write" : "read",
               address,
               slave_error,
               error
               ));
    check_wait(write, address, slave_error, wait_cycles, what);
  endtask

  // The bounds of normal operation apply, because the registers are reached
  // after the counter RAM walk, the RAM window after the clear walk, and no
  // one-second latch runs
  function void check_wait(input bit write, input reg_addr_t address, input bit slave_error,
                           input int wait_cycles, input string what);
    apb_access_e kind = apb_access_kind(address, write, slave_error);
    if (wait_cycles < int'(apb_wait_min(kind)) || wait_cycles > int'(apb_wait_max(kind)))
      env.fail($sformatf(
               "%s: %s at 0x%04h waited %0d cycles, bounds %0d to %0d",
               what,
               apb_access_name(kind),
               address,
               wait_cycles,
               apb_wait_min(kind),
               apb_wait_max(kind)
               ));
  endfunction

  function logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  task check_registers();
    logic [31:0] value;
    logic [31:0] previous;
    foreach (regs[r]) begin
      tx_reg_t item = regs[r];
      expect_access(0, item.offset, 0, 0, !item.present, value, item.name);
      if (item.present && item.check_reset && ((value ^ item.reset) & ~item.loose) != 0)
        env.fail($sformatf("%s reads %08h after reset, expected %08h", item.name, value, item.reset
                 ));
      previous = value;
      case (item.access)
        TX_REG_RW: begin
          logic [31:0] data = $urandom | item.keep;
          logic [ 3:0] strobe = 4'($urandom);
          logic [31:0] expected;
          expect_access(1, item.offset, data, 4'hF, !item.present, value, item.name);
          expect_access(0, item.offset, 0, 0, !item.present, value, item.name);
          expected = data & item.mask;
          if (item.present && ((value ^ expected) & ~item.loose) != 0)
            env.fail(
                $sformatf(
                "%s reads %08h after writing %08h, expected %08h", item.name, value, data, expected
                ));
          data = $urandom | item.keep;
          expect_access(1, item.offset, data, strobe, !item.present, value, item.name);
          expect_access(0, item.offset, 0, 0, !item.present, value, item.name);
          expected = (expected & ~strobe_mask(strobe)) | (data & strobe_mask(strobe) & item.mask);
          if (item.present && ((value ^ expected) & ~item.loose) != 0)
            env.fail($sformatf(
                     "%s reads %08h after a write with strobes %b, expected %08h",
                     item.name,
                     value,
                     strobe,
                     expected
                     ));
          expect_access(1, item.offset, item.reset, 4'hF, !item.present, value, item.name);
        end
        TX_REG_RO: begin
          expect_access(1, item.offset, ~previous, 4'hF, 1, value, item.name);
          if (item.present && item.check_reset) begin
            expect_access(0, item.offset, 0, 0, 0, value, item.name);
            if (value != previous)
              env.fail(
                  $sformatf(
                  "%s changed from %08h to %08h after a refused write", item.name, previous, value
                  ));
          end
        end
        default: expect_access(1, item.offset, 32'h0, 4'hF, !item.present, value, item.name);
      endcase
    end

    // Offsets outside the map, and paddr[1:0] ignored
    begin
      int unmapped[] = '{
          16'h0008,
          16'h00FC,
          16'h0120,
          16'h0220,
          16'h0260,
          16'h0314,
          16'h0318,
          16'h0360,
          16'h0420,
          16'h0510,
          16'h0560,
          16'h0590,
          16'h05E0,
          16'h0604,
          16'h0708,
          16'h0840,
          16'h0900,
          16'h0FFC,
          16'h1C00,
          16'h1FFC,
          16'h2000,
          16'h8000,
          16'hFFFC
      };
      foreach (unmapped[i]) begin
        expect_access(0, reg_addr_t'(unmapped[i]), 0, 0, 1, value, "unmapped");
        expect_access(1, reg_addr_t'(unmapped[i]), $urandom, 4'hF, 1, value, "unmapped");
      end
      for (int low = 1; low < 4; low++) begin
        expect_access(0, reg_addr_t'(low), 0, 0, 0, value, "ID with paddr[1:0] set");
        if (value != ID_VALUE) env.fail($sformatf("ID at offset %0d reads %08h", low, value));
      end
    end
  endtask

  // One word in every RAM region, PSLVERR where the macro is missing
  task check_ram_window();
    logic [31:0] value;
    logic [31:0] first;
    for (int start = 0; start < 16'h0C00; start += 64) begin
      int          macro = start / 512;
      bit          present = ram_macro_present(env.cfg, macro);
      int          address = start + 4 * $urandom_range(15);
      logic [31:0] data = $urandom;
      logic [ 3:0] strobe = 4'($urandom_range(15, 1));
      // Skip the received regions, which the engines write
      if ((start % 256) == 64 || (start % 256) == 128 || start == 16'h0800 || start == 16'h0A00 ||
          (start > 16'h0800 && start < 16'h0900) || (start > 16'h0A00 && start < 16'h0B00))
        continue;
      expect_access(1, reg_addr_t'(16'h1000 + address), data, 4'hF, !present, value, "RAM");
      expect_access(0, reg_addr_t'(16'h1000 + address), 0, 0, !present, first, "RAM");
      if (present && first != data)
        env.fail($sformatf("RAM byte 0x%03h reads %08h after writing %08h", address, first, data));
      data = $urandom;
      expect_access(1, reg_addr_t'(16'h1000 + address), data, strobe, !present, value, "RAM");
      expect_access(0, reg_addr_t'(16'h1000 + address), 0, 0, !present, value, "RAM");
      if (present && value != ((first & ~strobe_mask(strobe)) | (data & strobe_mask(strobe))))
        env.fail($sformatf(
                 "RAM byte 0x%03h reads %08h after a write with strobes %b", address, value, strobe
                 ));
      if (present) begin
        expect_access(1, reg_addr_t'(16'h1000 + address), 32'h0, 4'hF, 0, value, "RAM");
        for (int b = 0; b < 4; b++) tx_model.ram_write(address + b, 8'h00, env.cycle);
      end
    end
  endtask

  // Transmit RAM bytes rewritten while the transmitter reads them
  task ram_collisions();
    terminate_all();
    short_integration();
    restart_configured();
    if (env.cfg.ftfl) write_reg(FTFL_CTRL, 32'h0000_0301);
    mapper.slot_mode = TX_SLOTS_RANDOM;
    fill_tx_ram(EXPECTED_PT_RESET, 8'($urandom));
    check_from_next_frame();
    for (int i = 0; i < 400; i++) begin
      int t = $urandom_range(num_trails(env.cfg) - 1);
      case ($urandom_range(
          2
      ))
        0: write_ram(t * 256 + RAM_TTI_TX + 4 * $urandom_range(15), $urandom);
        1: write_ram(RAM_PSI_TX + 4 * $urandom_range(63), $urandom);
        default: if (env.cfg.ftfl) write_ram(RAM_FTFL_TX + 4 * $urandom_range(63), $urandom);
      endcase
      env.wait_cycles($urandom_range(20));
    end
    wait_tx_frames(3);
  endtask

  virtual task tx_body();
    logic [31:0] value;
    build_map();
    // The line carries noise while registers hold test values
    restart($urandom_range(6, 1), WORD_BYTES * 20000, 0);
    check_registers();
    env.wait_cycles(RAM_CLEAR_CYCLES);
    check_ram_window();
    $display("APB MAP: %0d registers, %0d accesses", regs.size(), accesses);
    ram_collisions();
  endtask
endclass
