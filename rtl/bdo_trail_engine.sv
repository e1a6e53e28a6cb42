// Time-shared SM, PM and TCM trail monitor with its state in the counter RAM.

module bdo_trail_engine
  import bdo_pkg::*;
  import bdo_trail_pkg::*;
#(
    parameter bdo_cfg_t CFG = BDO_CFG_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            run,  // released reset, for data paths
    input  slot_t                           slot,
    input  oh_row_t                         oh_row,
    input  trail_cfg_t     [MAX_TRAILS-1:0] trail_cfg,
    input  persist_cfg_t                    persist,
    input  logic                            ram_ready,
    output ram_req_t                        ram_req,
    input  ram_rsp_t                        ram_rsp,
    input  cnt_rd_req_t                     cnt_rd_req,
    output cnt_rd_rsp_t                     cnt_rd_rsp,
    input  trail_reg_req_t                  reg_req,
    output trail_reg_rsp_t                  reg_rsp,
    output logic           [MAX_TRAILS-1:0] irq_summary,
    output trail_defects_t [MAX_TRAILS-1:0] defects,
    output bwd_report_t                     bwd_report
);

  // CONSTANTS
  localparam int unsigned NUM_TRAILS = 2 + int'(CFG.tcm_levels);
  localparam int unsigned CNT_DEPTH = 64;
  localparam int unsigned CYCLE_W = 4;
  localparam int unsigned ERRORS_W = 4;

  typedef logic [CNT_ADDR_W-1:0] cnt_addr_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [ERRORS_W-1:0] errors_t;  // 0 to 8

  localparam errors_t BEI_MAX = errors_t'(8);
  localparam cycle_t OVERHEAD_LAST = cycle_t'(TRAIL_SLOT_CYCLES - 1);
  localparam cycle_t PASS_LAST = cycle_t'(PASS_SLOT_CYCLES - 1);

  // ROW LAYOUT
  // Rows 0 to 31 are the counters {bank, trail, far_end}. Each trail owns two
  // state rows at {10, trail, row} and a configuration row at {11, trail, 0}.
  localparam logic [1:0] ROWS_STATE = 2'b10;
  localparam logic [1:0] ROWS_CONFIG = 2'b11;

  function automatic cnt_addr_t state_addr(input trail_t trail, input logic row);
    return {ROWS_STATE, trail, row};
  endfunction

  function automatic cnt_addr_t config_addr(input trail_t trail);
    return {ROWS_CONFIG, trail, 1'b0};
  endfunction

  // State and configuration rows are stored as the exclusive OR of their value
  // and their reset value, so the reset walk writes zeros.
  function automatic cnt_t stored(input cnt_t value, input cnt_t reset_value);
    return value ^ reset_value;
  endfunction

  localparam cnt_t STATE0_RESET_WORD = cnt_t'(TRAIL_STATE0_RESET);
  localparam cnt_t STATE1_RESET_WORD = cnt_t'(TRAIL_STATE1_RESET);
  localparam cnt_t CONFIG_RESET_WORD = cnt_t'(TRAIL_CONFIG_RESET);

  // HELPERS
  function automatic logic slot_is_trail(input slot_id_e id);
    unique case (id)
      SLOT_SM:   return 1'b1;
      SLOT_PM:   return 1'b1;
      SLOT_TCM1: return CFG.tcm_levels >= 3'd1;
      SLOT_TCM2: return CFG.tcm_levels >= 3'd2;
      SLOT_TCM3: return CFG.tcm_levels >= 3'd3;
      SLOT_TCM4: return CFG.tcm_levels >= 3'd4;
      SLOT_TCM5: return CFG.tcm_levels >= 3'd5;
      SLOT_TCM6: return CFG.tcm_levels >= 3'd6;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic trail_t slot_trail(input slot_id_e id);
    unique case (id)
      SLOT_PM:   return TRAIL_PM;
      SLOT_TCM1: return trail_tcm(1);
      SLOT_TCM2: return trail_tcm(2);
      SLOT_TCM3: return trail_tcm(3);
      SLOT_TCM4: return trail_tcm(4);
      SLOT_TCM5: return trail_tcm(5);
      SLOT_TCM6: return trail_tcm(6);
      default:   return TRAIL_SM;
    endcase
  endfunction

  function automatic errors_t popcount8(input logic [7:0] value);
    errors_t count;
    count = '0;
    for (int i = 0; i < 8; i++) begin
      count = count + errors_t'(value[i]);
    end
    return count;
  endfunction

  function automatic cnt_t add_saturate(input cnt_t base, input errors_t amount);
    logic [CNT_W:0] sum;
    sum = {1'b0, base} + (CNT_W + 1)'(amount);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  function automatic logic [7:0] merge_bits(input logic [7:0] value, input logic [7:0] bits,
                                            input logic [7:0] wdata);
    return (value & ~bits) | (wdata & bits);
  endfunction

  // SLOT DECODE
  trail_t            trail_now;
  logic              start_trail;
  trail_mode_e       mode_now;
  logic              tti_now;
  logic        [7:0] tti_byte_now;
  logic        [7:0] bip_byte_now;
  logic        [7:0] status_byte_now;
  errors_t           near_now;
  errors_t           far_now;

  assign trail_now   = slot_trail(slot.id);
  assign start_trail = slot.start && slot_is_trail(slot.id);
  assign mode_now    = trail_cfg[trail_now].mode;
  assign tti_now     = (mode_now != MODE_OFF) && slot.overhead && ram_ready;

  always_comb begin
    tti_byte_now    = '0;
    bip_byte_now    = '0;
    status_byte_now = '0;
    for (int t = 0; t < MAX_TRAILS; t++) begin
      if (trail_now == trail_t'(t)) begin
        tti_byte_now    = oh_row[trail_col(t)-1];
        bip_byte_now    = oh_row[trail_col(t)];
        status_byte_now = oh_row[trail_col(t)+1];
      end
    end
  end

  always_comb begin
    near_now = '0;
    far_now  = '0;
    if (slot.overhead) begin
      near_now = popcount8(bip_byte_now ^ slot.bip);
      if (errors_t'(status_byte_now[7:4]) <= BEI_MAX) begin
        far_now = errors_t'(status_byte_now[7:4]);
      end
    end
  end

  // SLOT SCHEDULE
  // A slot with overhead makes its ten counter-RAM accesses in cycles 0 to 9
  // and a slot without overhead its six in cycles 0 to 5. The last two cycles
  // of either are left to register accesses and counter reads.
  typedef enum logic [3:0] {
    STEP_READ_STATE0  = 4'd0,
    STEP_READ_STATE1  = 4'd1,
    STEP_READ_CONFIG  = 4'd2,
    STEP_READ_NEAR    = 4'd3,
    STEP_READ_FAR     = 4'd4,
    STEP_WRITE_NEAR   = 4'd5,
    STEP_WRITE_FAR    = 4'd6,
    STEP_WRITE_STATE0 = 4'd7,
    STEP_WRITE_STATE1 = 4'd8,
    STEP_WRITE_CONFIG = 4'd9,
    STEP_FREE         = 4'd15
  } step_e;

  logic              busy_q;  // a trail slot is past its first cycle
  cycle_t            cycle_q;
  cycle_t            cycle_now;
  logic              in_slot;
  step_e             step;
  trail_mode_e       mode_q;
  trail_mode_e       mode_slot;
  logic              off_slot;
  logic              tti_q;
  logic              capture;
  errors_t           near_q;
  errors_t           far_q;
  logic        [7:0] tti_byte_q;
  logic              biae_q;
  logic              bdi_q;
  logic        [2:0] stat_q;  // SM: IAE in bit 2
  logic        [3:0] stat_persist_q;
  logic        [3:0] tti_persist_q;

  assign cycle_now = start_trail ? '0 : cycle_q;
  assign in_slot   = start_trail || busy_q;
  assign mode_slot = start_trail ? mode_now : mode_q;
  assign off_slot  = mode_slot == MODE_OFF;
  assign capture   = tti_q && slot.accept;

  always_comb begin
    step = STEP_FREE;
    if (in_slot) begin
      if (slot.overhead) begin
        if (cycle_now <= cycle_t'(STEP_WRITE_CONFIG)) begin
          step = step_e'(cycle_now);
        end
      end else if (cycle_now == '0) begin
        step = STEP_READ_CONFIG;
      end else if (cycle_now <= cycle_t'(STEP_WRITE_CONFIG - STEP_READ_FAR)) begin
        step = step_e'(cycle_now + cycle_t'(STEP_READ_FAR));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      cycle_q <= '0;
    end else if (start_trail) begin
      busy_q  <= 1'b1;
      cycle_q <= cycle_t'(1);
    end else if (busy_q) begin
      busy_q  <= cycle_q != (slot.overhead ? OVERHEAD_LAST : PASS_LAST);
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Everything the slot uses later is taken in its first cycle, because the
  // next row may overwrite the row buffer while the slot runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= MODE_OFF;
      tti_q  <= 1'b0;
    end else if (start_trail) begin
      mode_q <= mode_now;
      tti_q  <= tti_now;
    end
  end

  always_ff @(posedge clk) begin
    if (start_trail) begin
      near_q         <= near_now;
      far_q          <= far_now;
      tti_byte_q     <= tti_byte_now;
      biae_q         <= (trail_now != TRAIL_PM) && (status_byte_now[7:4] == BEI_BIAE);
      bdi_q          <= status_byte_now[3];
      stat_q         <= status_byte_now[2:0];
      stat_persist_q <= persist.stat_persist;
      tti_persist_q  <= persist.tti_persist;
    end
  end

  // BYTE RAM
  // Expected, accepted and received bytes are read in cycles 1 to 3, once the
  // bank pointer is known, and the new byte is written in cycle 4.
  trail_state0_t       state0_q;
  ram_addr_t           accepted_region;
  ram_addr_t           received_region;
  tti_index_t          tti_index;
  logic          [7:0] expected_q;
  logic          [7:0] accepted_q;
  logic          [7:0] received_q;

  assign tti_index       = slot.mfas[TTI_INDEX_W-1:0];
  assign accepted_region = state0_q.bank ? RAM_TTI_BANK_B : RAM_TTI_BANK_A;
  assign received_region = state0_q.bank ? RAM_TTI_BANK_A : RAM_TTI_BANK_B;

  always_comb begin
    ram_req = '0;
    if (busy_q && slot.overhead) begin
      unique case (cycle_q)
        cycle_t'(1): begin
          ram_req.valid = tti_q;
          ram_req.addr  = ram_tti_addr(trail_now, RAM_TTI_EXPECTED, tti_index);
        end
        cycle_t'(2): begin
          ram_req.valid = tti_q;
          ram_req.addr  = ram_tti_addr(trail_now, accepted_region, tti_index);
        end
        cycle_t'(3): begin
          ram_req.valid = tti_q;
          ram_req.addr  = ram_tti_addr(trail_now, received_region, tti_index);
        end
        cycle_t'(4): begin
          ram_req.valid = capture;
          ram_req.write = 1'b1;
          ram_req.addr  = ram_tti_addr(trail_now, received_region, tti_index);
          ram_req.wdata = tti_byte_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (busy_q && slot.overhead) begin
      if (cycle_q == cycle_t'(3)) begin
        expected_q <= ram_rsp.rdata;
      end
      if (cycle_q == cycle_t'(4)) begin
        accepted_q <= ram_rsp.rdata;
      end
      if (cycle_q == cycle_t'(5)) begin
        received_q <= ram_rsp.rdata;
      end
    end
  end

  // COUNTER RAM PORT
  // The port serves, in order: the reset walk, the slot, an APB counter read,
  // and a register access. A register write reads its row in one free cycle
  // and writes it in the next. If a slot starts in between, the write is
  // dropped and its read repeated in the next free cycle, so it never lands
  // between a slot's read of the row and its write-back.
  typedef enum logic [2:0] {
    READ_NONE     = 3'd0,
    READ_STATE0   = 3'd1,
    READ_STATE1   = 3'd2,
    READ_CONFIG   = 3'd3,
    READ_COUNT    = 3'd4,
    READ_APB      = 3'd5,
    READ_REGISTER = 3'd6,
    READ_MODIFY   = 3'd7
  } read_e;

  cnt_addr_t     cnt_ram_addr;
  logic          cnt_ram_ce;
  logic          cnt_ram_we;
  cnt_t          cnt_ram_wdata;
  cnt_t          cnt_ram_rdata;
  read_e         read_now;
  read_e         read_q;
  cnt_addr_t     walk_addr;
  logic          walk_done;
  logic          bank_sel;  // accumulating bank
  logic          latch_busy;
  logic          write_bank;
  logic          slot_ce;
  logic          port_free;
  logic          apb_issue;
  logic          reg_issue;
  logic          reg_commit;
  cnt_t          count_q;
  cnt_t          near_write;
  cnt_t          far_write;
  trail_state0_t next_state0;
  trail_state1_t next_state1;
  trail_config_t config_q;
  trail_config_t config_write;
  trail_config_t config_read;
  trail_config_t config_commit;

  assign write_bank = slot.latch ? !bank_sel : bank_sel;

  // Slots without overhead touch rows only to latch, or to hold an off trail clear
  always_comb begin
    slot_ce = 1'b0;
    if (step != STEP_FREE) begin
      if (slot.overhead) begin
        slot_ce = 1'b1;
      end else if (step == STEP_WRITE_NEAR || step == STEP_WRITE_FAR) begin
        slot_ce = off_slot || slot.latch;
      end else begin
        slot_ce = off_slot;
      end
    end
  end

  assign port_free = walk_done && (step == STEP_FREE);
  assign reg_commit = port_free && (read_q == READ_MODIFY);
  assign apb_issue = port_free && !reg_commit && cnt_rd_req.valid && !latch_busy &&
      (read_q != READ_APB);
  assign reg_issue = port_free && !reg_commit && !apb_issue && reg_req.valid &&
      (read_q != READ_REGISTER) && (read_q != READ_MODIFY);

  always_comb begin
    near_write = '0;
    far_write  = '0;
    if (!off_slot) begin
      near_write = slot.latch ? cnt_t'(near_q) : add_saturate(count_q, near_q);
      far_write  = slot.latch ? cnt_t'(far_q) : add_saturate(count_q, far_q);
    end
  end

  // Register writes merge their bits into the row read in the cycle before
  assign config_read = trail_config_t'(cnt_ram_rdata);

  always_comb begin
    config_commit = config_read;
    unique case (reg_req.field)
      TRAIL_REG_STICKY:
      config_commit.sticky = merge_bits(config_read.sticky, reg_req.bits, reg_req.wdata);
      TRAIL_REG_MASK:
      config_commit.mask = merge_bits(config_read.mask, reg_req.bits, reg_req.wdata);
      TRAIL_REG_TIM_MASK: begin
        config_commit.tim_mask =
            3'(merge_bits(8'(config_read.tim_mask), reg_req.bits, reg_req.wdata));
      end
      default: ;
    endcase
  end

  always_comb begin
    cnt_ram_ce    = 1'b0;
    cnt_ram_we    = 1'b0;
    cnt_ram_addr  = '0;
    cnt_ram_wdata = '0;
    read_now      = READ_NONE;
    if (!walk_done) begin
      cnt_ram_ce   = 1'b1;
      cnt_ram_we   = 1'b1;
      cnt_ram_addr = walk_addr;
    end else if (step != STEP_FREE) begin
      cnt_ram_ce = slot_ce;
      unique case (step)
        STEP_READ_STATE0: begin
          cnt_ram_addr = state_addr(trail_now, 1'b0);
          read_now     = READ_STATE0;
        end
        STEP_READ_STATE1: begin
          cnt_ram_addr = state_addr(trail_now, 1'b1);
          read_now     = READ_STATE1;
        end
        STEP_READ_CONFIG: begin
          cnt_ram_addr = config_addr(trail_now);
          read_now     = READ_CONFIG;
        end
        STEP_READ_NEAR: begin
          cnt_ram_addr = cnt_addr(bank_sel, trail_now, 1'b0);
          read_now     = READ_COUNT;
        end
        STEP_READ_FAR: begin
          cnt_ram_addr = cnt_addr(bank_sel, trail_now, 1'b1);
          read_now     = READ_COUNT;
        end
        STEP_WRITE_NEAR: begin
          cnt_ram_we    = 1'b1;
          cnt_ram_addr  = cnt_addr(write_bank, trail_now, 1'b0);
          cnt_ram_wdata = near_write;
        end
        STEP_WRITE_FAR: begin
          cnt_ram_we    = 1'b1;
          cnt_ram_addr  = cnt_addr(write_bank, trail_now, 1'b1);
          cnt_ram_wdata = far_write;
        end
        STEP_WRITE_STATE0: begin
          cnt_ram_we    = 1'b1;
          cnt_ram_addr  = state_addr(trail_now, 1'b0);
          cnt_ram_wdata = stored(cnt_t'(next_state0), STATE0_RESET_WORD);
        end
        STEP_WRITE_STATE1: begin
          cnt_ram_we    = 1'b1;
          cnt_ram_addr  = state_addr(trail_now, 1'b1);
          cnt_ram_wdata = stored(cnt_t'(next_state1), STATE1_RESET_WORD);
        end
        default: begin
          cnt_ram_we    = 1'b1;
          cnt_ram_addr  = config_addr(trail_now);
          cnt_ram_wdata = stored(cnt_t'(config_write), CONFIG_RESET_WORD);
        end
      endcase
    end else if (reg_commit) begin
      cnt_ram_ce    = 1'b1;
      cnt_ram_we    = 1'b1;
      cnt_ram_addr  = config_addr(reg_req.trail);
      cnt_ram_wdata = cnt_t'(config_commit);
    end else if (apb_issue) begin
      cnt_ram_ce   = 1'b1;
      cnt_ram_addr = cnt_addr(!bank_sel, cnt_rd_req.index[CNT_ADDR_W-3:1], cnt_rd_req.index[0]);
      read_now     = READ_APB;
    end else if (reg_issue) begin
      cnt_ram_ce   = 1'b1;
      cnt_ram_addr = config_addr(reg_req.trail);
      read_now     = reg_req.write ? READ_MODIFY : READ_REGISTER;
    end
    if (!cnt_ram_ce || cnt_ram_we) begin
      read_now = READ_NONE;
    end
  end

  bdo_ram_sp #(
      .WIDTH(CNT_W),
      .DEPTH(CNT_DEPTH)
  ) u_cnt_ram (
      .clk  (clk),
      .ce   (cnt_ram_ce),
      .we   (cnt_ram_we),
      .addr (cnt_ram_addr),
      .wdata(cnt_ram_wdata),
      .rdata(cnt_ram_rdata)
  );

  // The macro powers up with random contents, so every row is written with
  // its reset value (zero in stored form) after reset, in 64 cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_addr <= '0;
      walk_done <= 1'b0;
    end else if (!walk_done) begin
      walk_addr <= walk_addr + 1'b1;
      walk_done <= walk_addr == cnt_addr_t'(CNT_DEPTH - 1);
    end
  end

  // Read data is registered before any logic uses it. Each register is
  // loaded by its slot before it is read, so none of them is reset.
  trail_state1_t state1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= READ_NONE;
    end else begin
      read_q <= read_now;
    end
  end

  always_ff @(posedge clk) begin
    unique case (read_q)
      READ_STATE0: state0_q <= trail_state0_t'(stored(cnt_ram_rdata, STATE0_RESET_WORD));
      READ_STATE1: state1_q <= trail_state1_t'(stored(cnt_ram_rdata, STATE1_RESET_WORD));
      READ_CONFIG: config_q <= trail_config_t'(stored(cnt_ram_rdata, CONFIG_RESET_WORD));
      READ_COUNT:  count_q <= cnt_ram_rdata;
      default:     ;
    endcase
  end

  // Bank swap once the last trail of a latching frame or pass has written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_sel   <= 1'b0;
      latch_busy <= 1'b0;
    end else if (start_trail && slot.latch) begin
      latch_busy <= 1'b1;
    end else if (step == STEP_WRITE_FAR && slot.latch && (trail_now == TRAIL_PM)) begin
      bank_sel   <= !bank_sel;
      latch_busy <= 1'b0;
    end
  end

  // APB counter reads and register accesses are answered from the macro output
  always_comb begin
    cnt_rd_rsp       = '0;
    cnt_rd_rsp.valid = read_q == READ_APB;
    cnt_rd_rsp.data  = cnt_ram_rdata;
    reg_rsp          = '0;
    reg_rsp.done     = (read_q == READ_REGISTER) || reg_commit;
    unique case (reg_req.field)
      TRAIL_REG_STICKY: reg_rsp.rdata = config_read.sticky;
      TRAIL_REG_MASK:   reg_rsp.rdata = config_read.mask;
      default:          reg_rsp.rdata = 8'(config_read.tim_mask);
    endcase
  end

  // NEXT STATE
  bdo_trail_update u_update (
      .trail       (trail_now),
      .mode        (mode_q),
      .overhead    (slot.overhead),
      .tti         (tti_q),
      .capture     (capture),
      .tti_index   (tti_index),
      .tti_byte    (tti_byte_q),
      .biae_now    (biae_q),
      .bdi_now     (bdi_q),
      .stat_now    (stat_q),
      .expected    (expected_q),
      .accepted    (accepted_q),
      .received    (received_q),
      .stat_persist(stat_persist_q),
      .tti_persist (tti_persist_q),
      .state0      (state0_q),
      .state1      (state1_q),
      .config_row  (config_q),
      .next_state0 (next_state0),
      .next_state1 (next_state1),
      .next_config (config_write)
  );

  // RAW DEFECTS AND INTERRUPT SUMMARY
  // The flops of a level mirror its configuration row: they load the raw
  // copy and the summary from every write of the row. Only the slot's
  // write-back changes the copy, because a register commit writes it back as
  // read and the walk writes the reset entry.
  logic raw_write;
  logic config_row_write;
  trail_t config_row_trail;
  logic summary_now;

  // The TIM mask of a written row has no flop
  /* verilator lint_off UNUSEDSIGNAL */
  trail_config_t config_row_word;  // stored form
  /* verilator lint_on UNUSEDSIGNAL */

  assign raw_write = (step == STEP_WRITE_CONFIG) && slot_ce;
  assign config_row_write = cnt_ram_ce && cnt_ram_we &&
      (cnt_ram_addr[CNT_ADDR_W-1-:2] == ROWS_CONFIG);
  assign config_row_trail = cnt_ram_addr[CNT_ADDR_W-3:1];
  assign config_row_word = trail_config_t'(cnt_ram_wdata);
  assign summary_now = |(config_row_word.sticky & config_row_word.mask);

  trail_raw_t [MAX_TRAILS-1:0] raw;

  for (genvar t = 0; t < MAX_TRAILS; t++) begin : g_trail
    if (t < NUM_TRAILS) begin : g_present
      logic       load_clk;
      trail_raw_t raw_q;
      logic       summary_q;

      bdo_clock_gate u_gate (
          .clk      (clk),
          .run      (run),
          .enable   (config_row_write && (config_row_trail == trail_t'(t))),
          .gated_clk(load_clk)
      );

      always_ff @(posedge load_clk or negedge rst_n) begin
        if (!rst_n) begin
          raw_q     <= TRAIL_RAW_RESET;
          summary_q <= 1'b0;
        end else begin
          raw_q     <= trail_raw_kept(trail_t'(t), config_row_word.raw ^ TRAIL_RAW_RESET);
          summary_q <= summary_now;
        end
      end

      assign raw[t]         = raw_q;
      assign defects[t]     = trail_raw_defects(trail_t'(t), raw_q);
      assign irq_summary[t] = summary_q;
    end else begin : g_absent
      assign raw[t]         = TRAIL_RAW_RESET;
      assign defects[t]     = '0;
      assign irq_summary[t] = 1'b0;
    end
  end

  // BACKWARD REPORT
  always_comb begin
    bwd_report            = '0;
    bwd_report.valid      = busy_q && (cycle_q == cycle_t'(1)) && (mode_q == MODE_TERMINATE);
    bwd_report.trail      = trail_now;
    bwd_report.violations = near_q;
    bwd_report.overhead   = slot.overhead;
    bwd_report.mfas       = slot.mfas;
  end

  // Transmit-side fields, the other persistence counts and the spare index bit
  logic unused_inputs;
  assign unused_inputs = ^{trail_cfg, persist, ram_rsp.grant, ram_rsp.rvalid, cnt_rd_req.index};

  // ASSERTIONS
`ifndef SYNTHESIS
  // The disable condition samples the reset net, which Verilator otherwise
  // reports as a flop input.
  /* verilator lint_off SYNCASYNCNET */
  logic [MAX_TRAILS-1:0][1:0] served;  // overhead slots since the last SM overhead slot
  logic pass_seen;
  logic sm_seen;
  logic start_sm_overhead;
  logic [$bits(slot_t)-2:0] slot_fields;
  trail_raw_t [MAX_TRAILS-1:0] raw_last;
  logic raw_write_q;
  trail_t raw_trail_q;
  logic [RAM_READ_LATENCY:1] read_history;
  logic cnt_wait_q;
  logic [CNT_ADDR_W-2:0] cnt_index_q;
  logic config_open;  // the slot has read its row and not written it back
  logic state_row_write;
  trail_t row_trail;
  trail_raw_t copy_read;

  assign slot_fields = {slot.id, slot.overhead, slot.accept, slot.latch, slot.mfas, slot.bip};
  assign start_sm_overhead = start_trail && slot.overhead && (trail_now == TRAIL_SM);
  assign state_row_write = cnt_ram_ce && cnt_ram_we && (cnt_ram_addr[CNT_ADDR_W-1-:2] == ROWS_STATE);
  assign row_trail = cnt_ram_addr[CNT_ADDR_W-3:1];
  assign copy_read = config_read.raw ^ TRAIL_RAW_RESET;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served    <= '0;
      pass_seen <= 1'b0;
      sm_seen   <= 1'b0;
    end else if (start_sm_overhead) begin
      served    <= '0;
      pass_seen <= 1'b0;
      sm_seen   <= 1'b1;
    end else if (start_trail) begin
      if (slot.overhead && (served[trail_now] != 2'd3)) begin
        served[trail_now] <= served[trail_now] + 2'd1;
      end
      if (!slot.overhead || !slot.accept) begin
        pass_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_last     <= {MAX_TRAILS{TRAIL_RAW_RESET}};
      raw_write_q  <= 1'b0;
      raw_trail_q  <= TRAIL_SM;
      read_history <= '0;
      cnt_wait_q   <= 1'b0;
      cnt_index_q  <= '0;
      config_open  <= 1'b0;
    end else begin
      raw_last     <= raw;
      raw_write_q  <= raw_write;
      raw_trail_q  <= trail_now;
      read_history <= {read_history[RAM_READ_LATENCY-1:1], ram_req.valid && !ram_req.write};
      cnt_wait_q   <= cnt_rd_req.valid && !cnt_rd_rsp.valid;
      cnt_index_q  <= cnt_rd_req.index;
      if (read_now == READ_CONFIG) begin
        config_open <= 1'b1;
      end else if (step == STEP_WRITE_CONFIG || !in_slot) begin
        config_open <= 1'b0;
      end
    end
  end

  // Between two SM overhead slots in frame and multiframe every other present
  // trail has exactly one overhead slot, or at most one if a slot without
  // overhead or out of multiframe ran in between. Rows lost with the frame
  // alignment leave their trails unserved, and no pass covers them unless a
  // strobe is pending.
  for (genvar t = 1; t < NUM_TRAILS; t++) begin : g_served
    assert property (@(posedge clk) disable iff (!rst_n)
        start_sm_overhead && slot.accept && sm_seen && !pass_seen |-> served[t] == 2'd1)
    else $error("trail %0d not served exactly once in a frame", t);

    assert property (@(posedge clk) disable iff (!rst_n)
        start_sm_overhead && sm_seen |-> served[t] <= 2'd1)
    else $error("trail %0d served twice in a frame", t);
  end

  // The raw flops equal the copy that a slot reads from the row
  assert property (@(posedge clk) disable iff (!rst_n) read_q == READ_CONFIG |-> trail_raw_kept(
      trail_now, copy_read
  ) == raw[trail_now])
  else $error("raw defect flops differ from the copy in the configuration row");

  // Raw defects change only at the write-back of their own slot
  for (genvar t = 0; t < MAX_TRAILS; t++) begin : g_raw
    assert property (@(posedge clk) disable iff (!rst_n)
        raw[t] != raw_last[t] |-> raw_write_q && (raw_trail_q == trail_t'(t)))
    else $error("trail %0d raw defects changed outside its write-back", t);
  end

  // Rows of a trail are written only by its own slot, by a committed register
  // write (configuration row) and by the reset walk
  assert property (@(posedge clk) disable iff (!rst_n)
      state_row_write |-> !walk_done ||
      (step inside {STEP_WRITE_STATE0, STEP_WRITE_STATE1} && (row_trail == trail_now)))
  else $error("state row written outside its trail's slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      config_row_write |-> !walk_done || (step == STEP_WRITE_CONFIG && (row_trail == trail_now)) ||
      (reg_commit && (row_trail == reg_req.trail)))
  else $error("configuration row written outside its trail's slot and commits");

  assert property (@(posedge clk) disable iff (!rst_n)
      reg_commit |-> !(config_open && (reg_req.trail == trail_now)))
  else $error("register write between a slot's read and write-back of the row");

  // Slot spacing and hold. The sequencer derives the slot length from the
  // overhead flag as the engine does.
  assert property (@(posedge clk) disable iff (!rst_n) start_trail |-> !busy_q)
  else $error("trail slot started inside another trail slot");

  assert property (@(posedge clk) disable iff (!rst_n) start_trail |-> walk_done)
  else $error("trail slot started during the counter RAM walk");

  assert property (@(posedge clk) disable iff (!rst_n) start_trail && slot.overhead |=> $stable(
      slot_fields
  ) [* TRAIL_SLOT_CYCLES - 1])
  else $error("slot fields changed inside a slot");

  assert property (@(posedge clk) disable iff (!rst_n) start_trail && !slot.overhead |=> $stable(
      slot_fields
  ) [* PASS_SLOT_CYCLES - 1])
  else $error("slot fields changed inside a slot without overhead");

  // Byte RAM port
  assert property (@(posedge clk) disable iff (!rst_n) ram_req.valid |-> ram_ready)
  else $error("byte RAM request while the clear walk runs");

  assert property (@(posedge clk) disable iff (!rst_n) ram_req.valid && ram_ready |-> ram_rsp.grant)
  else $error("byte RAM request not granted");

  assert property (@(posedge clk) disable iff (!rst_n) ram_rsp.grant |-> ram_req.valid)
  else $error("byte RAM grant without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      ram_rsp.rvalid == read_history[RAM_READ_LATENCY])
  else $error("byte RAM read data not exactly two cycles after the read");

  // Counter RAM port, APB reads and register accesses
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_issue || reg_issue || reg_commit |-> step == STEP_FREE)
  else $error("counter RAM given to APB inside a slot's accesses");

  assert property (@(posedge clk) disable iff (!rst_n) apb_issue |-> !latch_busy && walk_done)
  else $error("counter read issued during a latch");

  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_wait_q |-> cnt_rd_req.valid && (cnt_rd_req.index == cnt_index_q))
  else $error("counter read request dropped before its response");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_trail && slot.latch |-> latch_busy || (trail_now == TRAIL_SM) || !sm_seen)
  else $error("latching slot without a latching SM slot before it");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.done |-> reg_req.valid)
  else $error("register access done without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && !reg_rsp.done |=> reg_req.valid && $stable(
      reg_req
  ))
  else $error("register request changed before it was done");

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.done |=> !reg_rsp.done)
  else $error("register access done twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid |-> int'(reg_req.trail) < NUM_TRAILS)
  else $error("register access to an absent trail");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
