// Register map: reset values, access types, PSLVERR, W1C, masks, summary and APB waits
class alarm_regs extends alarm_base;
  typedef struct {
    otl_reg_addr_t address;
    string         name;
    logic [31:0]   reset_value;
    logic [31:0]   writable;     // RW bits, zero for RO
    bit            counter;
  } reg_entry_t;

  reg_entry_t entries  [$];
  int         accesses;

  function new(input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
    super.new(name, vif, cfg);
    watchdog_cycles = 300_000;
    min_words_after_alignment = 0;
    min_rx_words = 0;
  endfunction

  function void add(input otl_reg_addr_t address, input string name, input logic [31:0] reset_value,
                    input logic [31:0] writable, input bit counter = 0);
    entries.push_back('{address: address, name: name, reset_value: reset_value,
                      writable: writable, counter: counter});
  endfunction

  function void build_map();
    logic [31:0] build = {
      22'h0, env.cfg.llm_insert, env.cfg.llm_restore, 3'h0, env.cfg.error_count_bits
    };
    add(OTL_REG_ID, "ID", OTL_ID_VALUE, '0);
    add(OTL_REG_BUILD, "BUILD", build, '0);
    add(OTL_REG_FRAME_CTRL, "FRAME_CTRL", 32'h0000_01D3, 32'h0000_03FF);
    add(OTL_REG_LANE_CTRL, "LANE_CTRL", 32'h0A0A_0A0A, 32'h0FFF_0FFF);
    add(OTL_REG_ALIGN_CTRL, "ALIGN_CTRL", 32'h003F_0A0A, 32'h00FF_0FFF);
    add(OTL_REG_LLM_CTRL, "LLM_CTRL", {30'h0, env.cfg.llm_insert, env.cfg.llm_restore}, 32'h3);
    add(OTL_REG_TX_CTRL, "TX_CTRL", 32'h0, 32'h3F);
    add(OTL_REG_BLOCK_STATUS, "BLOCK_STATUS", 32'h2, '0);
    for (int p = 0; p < OTL_LANES; p++) begin
      add(otl_position_reg(OTL_REG_LANE_STATUS, p), $sformatf("LANE_STATUS[%0d]", p), 32'h5, '0);
      add(otl_position_reg(OTL_REG_LANE_SKEW, p), $sformatf("LANE_SKEW[%0d]", p), 32'h0, '0);
      add(otl_position_reg(OTL_REG_LANE_STICKY, p), $sformatf("LANE_STICKY[%0d]", p), 32'h5, '0);
      add(otl_position_reg(OTL_REG_FAS_COUNT, p), $sformatf("FAS_COUNT[%0d]", p), 32'h0, '0, 1);
      add(otl_position_reg(OTL_REG_LLM_COUNT, p), $sformatf("LLM_COUNT[%0d]", p), 32'h0, '0, 1);
      add(otl_position_reg(OTL_REG_MFAS_COUNT, p), $sformatf("MFAS_COUNT[%0d]", p), 32'h0, '0, 1);
    end
    add(OTL_REG_BLOCK_STICKY, "BLOCK_STICKY", 32'h2, '0);
    add(OTL_REG_BLOCK_MASK, "BLOCK_MASK", 32'h0, 32'h0001_070F);
    add(OTL_REG_LANE_MASK, "LANE_MASK", 32'h0, 32'h3F);
    add(OTL_REG_IRQ_SUMMARY, "IRQ_SUMMARY", 32'h0, '0);
  endfunction

  function bit sticky_register(input otl_reg_addr_t address);
    return address == OTL_REG_BLOCK_STICKY ||
           (address >= OTL_REG_LANE_STICKY && address < OTL_REG_LANE_STICKY + 4 * OTL_LANES);
  endfunction

  // One transfer, its PSLVERR and its waits against the bounds
  task access (input bit write, input otl_reg_addr_t address, input logic [31:0] data,
               input logic [3:0] strobe, input bit error_expected, input int wait_expected,
               output logic [31:0] read_data);
    bit error;
    env.apb.transfer(write, address, data, strobe, read_data, error);
    accesses++;
    if (error != error_expected)
      env.fail($sformatf(
               "%s of 0x%04h: PSLVERR %0d, expected %0d",
               write ? "write" : "read",
               address,
               error,
               error_expected
               ));
    if (error && read_data != '0)
      env.fail($sformatf("access to 0x%04h returned PSLVERR with prdata %08h", address, read_data));
    if (env.apb.last_wait_cycles != wait_expected)
      env.fail($sformatf(
               "%s of 0x%04h waited %0d cycles, the bound is %0d",
               write ? "write" : "read",
               address,
               env.apb.last_wait_cycles,
               wait_expected
               ));
  endtask

  task read_expect(input reg_entry_t entry, input logic [31:0] expected);
    logic [31:0] value;
    access (0, entry.address, '0, 4'h0, 0, entry.counter ? OTL_COUNTER_WAIT : OTL_REGISTER_WAIT,
            value);
    if (value !== expected)
      env.fail($sformatf("%s reads %08h, expected %08h", entry.name, value, expected));
  endtask

  virtual task body();
    logic          [31:0] value;
    otl_reg_addr_t        unmapped[$];
    build_map();

    // Random lane words keep every position out of frame until the end
    env.rx_drive = 0;
    restart(8, 0);
    env.wait_cycles(COUNTER_WALK_CYCLES + 4);
    foreach (entries[i]) read_expect(entries[i], entries[i].reset_value);

    // Offsets outside the map
    unmapped = '{
        16'h0008,
        16'h00FC,
        16'h0114,
        16'h01FC,
        16'h0204,
        16'h027C,
        otl_position_reg(OTL_REG_LANE_STATUS, OTL_LANES),
        16'h02FC,
        otl_position_reg(OTL_REG_LANE_SKEW, OTL_LANES),
        16'h03FC,
        16'h0404,
        16'h047C,
        16'h0484,
        otl_position_reg(OTL_REG_LANE_STICKY, OTL_LANES),
        16'h057C,
        16'h0584,
        16'h0604,
        16'h07FC,
        otl_position_reg(OTL_REG_FAS_COUNT, OTL_LANES),
        otl_position_reg(OTL_REG_LLM_COUNT, OTL_LANES),
        otl_position_reg(OTL_REG_MFAS_COUNT, OTL_LANES),
        16'h0A00,
        16'h1000,
        16'hFFFC
    };
    foreach (unmapped[i]) begin
      access (0, unmapped[i], '0, 4'h0, 1, OTL_REGISTER_WAIT, value);
      access (1, unmapped[i], 32'hFFFF_FFFF, 4'hF, 1, OTL_REGISTER_WAIT, value);
    end

    // RO registers refuse writes, whatever pstrb is, and keep their value
    foreach (entries[i]) begin
      if (entries[i].writable != '0 || sticky_register(entries[i].address)) continue;
      access (1, entries[i].address, 32'hFFFF_FFFF, 4'hF, 1, OTL_REGISTER_WAIT, value);
      access (1, entries[i].address, 32'hFFFF_FFFF, 4'h0, 1, OTL_REGISTER_WAIT, value);
    end
    foreach (entries[i])
      if (entries[i].writable == '0 && !sticky_register(entries[i].address))
        read_expect(entries[i], entries[i].reset_value);

    check_sticky_writes();
    check_masks();
    check_status_registers();

    // RW registers, byte by byte. The frame period and the integration counts
    // change under the alarm model here, so the block is reset afterwards.
    alarms.checking = 0;
    foreach (entries[i]) if (entries[i].writable != '0) check_read_write(entries[i]);
    $display("%0d register accesses checked", accesses);
    env.rx_drive = 1;
    restart(8);
    short_integration();
    wait_model_aligned(6);
    check_status_registers();
  endtask

  // Random values, then each byte lane on its own. A FRAME_CTRL write that
  // would leave PERIOD at 0 is refused and changes nothing.
  task check_read_write(input reg_entry_t entry);
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] now_holds = entry.reset_value;
    for (int round = 0; round < 6; round++) begin
      logic [3:0] strobe = round < 2 ? 4'hF : 4'(1 << (round - 2));
      logic [31:0] result = now_holds;
      bit refused;
      written = {$urandom};
      for (int b = 0; b < 4; b++)
      if (strobe[b]) result[8*b+:8] = written[8*b+:8] & entry.writable[8*b+:8];
      refused = entry.address == OTL_REG_FRAME_CTRL && result == '0;
      access (1, entry.address, written, strobe, refused, OTL_REGISTER_WAIT, value);
      if (!refused) now_holds = result;
      read_expect(entry, now_holds);
    end
    access (1, entry.address, entry.reset_value, 4'hF, 0, OTL_REGISTER_WAIT, value);
    read_expect(entry, entry.reset_value);
  endtask

  // Sticky bits after reset, write one to clear, pstrb and the summary
  task check_sticky_writes();
    reg_entry_t block_entry;
    logic [31:0] value;
    foreach (entries[i]) if (entries[i].address == OTL_REG_BLOCK_STICKY) block_entry = entries[i];

    // Zeros and a low strobe leave the bits
    access (1, OTL_REG_BLOCK_STICKY, 32'h0, 4'hF, 0, OTL_REGISTER_WAIT, value);
    access (1, OTL_REG_BLOCK_STICKY, 32'hFFFF_FFFF, 4'h0, 0, OTL_REGISTER_WAIT, value);
    access (1, OTL_REG_BLOCK_STICKY, 32'hFFFF_FFFF, 4'hE, 0, OTL_REGISTER_WAIT, value);
    read_expect(block_entry, 32'h2);
    clear_block_sticky(32'h0000_0002);
    read_expect(block_entry, 32'h0);

    // One bit at a time on a position, then the others all at once
    begin
      int         p = $urandom_range(OTL_LANES - 1);
      reg_entry_t lane_entry;
      lane_entry.address = otl_position_reg(OTL_REG_LANE_STICKY, p);
      lane_entry.name = $sformatf("LANE_STICKY[%0d]", p);
      lane_entry.counter = 0;
      access (1, lane_entry.address, 32'hFFFF_FFFF, 4'h0, 0, OTL_REGISTER_WAIT, value);
      read_expect(lane_entry, 32'h5);
      clear_lane_sticky(p, 6'h01);
      read_expect(lane_entry, 32'h4);
      clear_lane_sticky(p, 6'h3E);
      read_expect(lane_entry, 32'h0);
    end
    for (int p = 0; p < OTL_LANES; p++)
      if (alarms.lane_sticky[p] != '0) clear_lane_sticky(p, 6'h3F);
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if (value != '0) env.fail($sformatf("IRQ_SUMMARY reads %08h with every mask clear", value));
  endtask

  // Masks raise the summary and irq for bits already set, and clears drop them
  task check_masks();
    logic [31:0] value;
    int          p = $urandom_range(OTL_LANES - 1);
    alarms.irq_tolerance = 3;

    // The OOR and OOL sticky bits of a new reset
    restart(8);
    env.wait_cycles(4);
    set_lane_mask(6'h04);
    env.wait_cycles(4);
    if (!vif.irq) env.fail("irq low with OOR sticky and enabled");
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if (value != 32'h000F_FFFF)
      env.fail($sformatf("IRQ_SUMMARY reads %08h, every position has OOR sticky", value));
    for (int q = 0; q < OTL_LANES; q++) if (q != p) clear_lane_sticky(q, 6'h04);
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if (value != 32'(1 << p))
      env.fail($sformatf("IRQ_SUMMARY reads %08h, only position %0d is left", value, p));
    clear_lane_sticky(p, 6'h04);
    env.wait_cycles(2);
    if (vif.irq) env.fail("irq high after the last enabled sticky bit was cleared");

    set_block_mask(32'h0000_0002);
    env.wait_cycles(4);
    read_reg(OTL_REG_IRQ_SUMMARY, value);
    if (value != 32'h0100_0000)
      env.fail($sformatf("IRQ_SUMMARY reads %08h, only BLOCK expected", value));
    if (!vif.irq) env.fail("irq low with OOL sticky and enabled");
    set_block_mask(32'h0);
    env.wait_cycles(2);
    if (vif.irq) env.fail("irq high after the block mask was cleared");
    set_lane_mask(6'h0);
    for (int q = 0; q < OTL_LANES; q++) clear_lane_sticky(q, 6'h3F);
    clear_block_sticky(32'hFFFF_FFFF);
  endtask
endclass
