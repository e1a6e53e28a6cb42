// APB4 register block, shared byte RAM with its arbiter and clear walk.

module bdo_regs
  import bdo_pkg::*;
#(
    parameter bdo_cfg_t CFG = BDO_CFG_DEFAULT,
    parameter type apb_req_t = bdo_pkg::apb_req_t,
    parameter type apb_rsp_t = bdo_pkg::apb_rsp_t,
    parameter type trail_reg_req_t = bdo_pkg::trail_reg_req_t,
    parameter type trail_reg_rsp_t = bdo_pkg::trail_reg_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  apb_req_t                        apb_req,
    output apb_rsp_t                        apb_rsp,
    output bdo_ctrl_t                       ctrl,
    input  bdo_status_t                     status,
    input  bdo_events_t                     events,
    input  ram_req_t                        trail_ram_req,
    output ram_rsp_t                        trail_ram_rsp,
    input  ram_req_t                        chan_ram_req,
    output ram_rsp_t                        chan_ram_rsp,
    input  ram_req_t                        tx_ram_req,
    output ram_rsp_t                        tx_ram_rsp,
    output logic                            ram_ready,
    output cnt_rd_req_t                     cnt_rd_req,
    input  cnt_rd_rsp_t                     cnt_rd_rsp,
    output trail_reg_req_t                  trail_reg_req,
    input  trail_reg_rsp_t                  trail_reg_rsp,
    input  logic           [MAX_TRAILS-1:0] trail_irq,
    output logic                            irq
);

  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_ADDR_W-1:0] addr_t;

  localparam int unsigned LANES = APB_DATA_W / 8;
  localparam int unsigned TRAIL_COUNT = num_trails(CFG);

  // REGISTER OFFSETS
  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_BUILD = 16'h0004;
  localparam addr_t ADDR_ALIGN_CTRL = 16'h0100;
  localparam addr_t ADDR_PERSIST_CTRL = 16'h0104;
  localparam addr_t ADDR_TX_CTRL = 16'h0108;
  localparam addr_t ADDR_PT_CTRL = 16'h010C;
  localparam addr_t ADDR_FTFL_CTRL = 16'h0110;
  localparam addr_t ADDR_APS_CTRL = 16'h0114;
  localparam addr_t ADDR_APS_TX_VALUE = 16'h0118;
  localparam addr_t ADDR_GCC_CTRL = 16'h011C;
  localparam addr_t ADDR_TRAIL_CTRL = 16'h0200;  // + 4t
  localparam addr_t ADDR_TIM_MASK = 16'h0240;  // + 4t
  localparam addr_t ADDR_ALIGN_STATUS = 16'h0300;
  localparam addr_t ADDR_ACTION_STATUS = 16'h0304;
  localparam addr_t ADDR_PT_STATUS = 16'h0308;
  localparam addr_t ADDR_FTFL_STATUS = 16'h030C;
  localparam addr_t ADDR_TX_STATUS = 16'h0310;
  localparam addr_t ADDR_APS_STATUS = 16'h0320;  // + 4l
  localparam addr_t ADDR_GCC_STATUS = 16'h0340;  // + 4c
  localparam addr_t ADDR_DEFECT_STATUS = 16'h0400;  // + 4t
  localparam addr_t ADDR_ALIGN_STICKY = 16'h0500;
  localparam addr_t ADDR_ACTION_STICKY = 16'h0504;
  localparam addr_t ADDR_CHAN_STICKY = 16'h0508;
  localparam addr_t ADDR_EVENT_STICKY = 16'h050C;
  localparam addr_t ADDR_DEFECT_STICKY = 16'h0540;  // + 4t
  localparam addr_t ADDR_ALIGN_MASK = 16'h0580;
  localparam addr_t ADDR_ACTION_MASK = 16'h0584;
  localparam addr_t ADDR_CHAN_MASK = 16'h0588;
  localparam addr_t ADDR_EVENT_MASK = 16'h058C;
  localparam addr_t ADDR_DEFECT_MASK = 16'h05C0;  // + 4t
  localparam addr_t ADDR_IRQ_SUMMARY = 16'h0600;
  localparam addr_t ADDR_FEC_CORRECTED = 16'h0700;
  localparam addr_t ADDR_FEC_UNCORRECTABLE = 16'h0704;
  localparam addr_t ADDR_COUNT = 16'h0800;  // + 8t, far end at + 4
  localparam addr_t ADDR_RAM_WINDOW = 16'h1000;

  localparam data_t ID_VALUE = 32'hBD00_0101;

  // RESET VALUES AND IMPLEMENTED BITS
  localparam data_t ALIGN_CTRL_RESET = {4'd0, 12'(LOF_FRAMES_3MS), 4'd0, 12'(LOF_FRAMES_3MS)};
  localparam data_t ALIGN_CTRL_BITS = 32'h0FFF_0FFF;
  localparam data_t PERSIST_CTRL_RESET = 32'h0000_0333;
  localparam data_t PERSIST_CTRL_BITS = 32'h0000_0FFF;
  localparam data_t TX_CTRL_RESET = 32'h0000_0000;
  localparam data_t TX_CTRL_BITS = 32'h0000_113F;
  localparam data_t PT_CTRL_RESET = 32'h0000_0007;
  localparam data_t PT_CTRL_BITS = 32'h0000_00FF;
  localparam data_t FTFL_CTRL_RESET = 32'h0000_0300;
  localparam data_t FTFL_CTRL_BITS = 32'h0000_0F01;
  localparam data_t APS_CTRL_RESET = 32'h0000_0300;
  localparam data_t APS_CTRL_BITS = 32'h0000_0F71;
  localparam data_t GCC_CTRL_RESET = 32'h0000_0000;
  localparam data_t GCC_CTRL_BITS = 32'h0000_FF03;
  localparam data_t TRAIL_CTRL_RESET = 32'h0000_1000;
  localparam data_t TRAIL_CTRL_BITS = 32'h0000_7103;

  localparam data_t ALIGN_BITS = 32'h0000_000F;
  localparam data_t ACTION_BITS = {18'd0, 6'((1 << CFG.tcm_levels) - 1), 8'h03};
  localparam data_t CHAN_BITS = 32'h0000_0003
      | (CFG.ftfl ? 32'h0000_0004 : 32'h0)
      | (CFG.aps ? 32'h0000_FF00 : 32'h0)
      | (CFG.gcc ? 32'h0077_0000 : 32'h0);
  localparam data_t EVENT_BITS = 32'h0000_000F;

  // Slot-held fields in the counter RAM
  localparam logic [7:0] DEFECT_FIELD_BITS = 8'hFF;
  localparam logic [7:0] TIM_MASK_FIELD_BITS = 8'h07;
  localparam logic [MAX_TRAILS-1:0] TRAILS_PRESENT = MAX_TRAILS'((1 << TRAIL_COUNT) - 1);

  // APB TRANSFER STATE
  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_RAM,
    APB_COUNTER,
    APB_TRAIL,
    APB_RESPOND
  } apb_state_e;

  apb_state_e             apb_state;
  logic                   req_write;
  addr_t                  req_addr;
  data_t                  req_wdata;
  logic       [LANES-1:0] req_strb;
  data_t                  rsp_data;
  logic                   rsp_error;

  // Decode results, valid in APB_DECODE
  logic                   dec_error;
  logic                   dec_ram;
  logic                   dec_counter;
  logic                   dec_trail_reg;
  trail_reg_e             dec_trail_field;
  data_t                  dec_rdata;
  data_t                  write_mask;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      write_mask[8*lane+:8] = {8{req_strb[lane]}};
    end
  end

  logic decoding;
  assign decoding = apb_state == APB_DECODE;

  function automatic data_t masked_write(input data_t current, input data_t wdata,
                                         input data_t lanes, input data_t bits);
    return ((current & ~lanes) | (wdata & lanes)) & bits;
  endfunction

  // CONFIGURATION REGISTERS
  data_t                  align_ctrl;
  data_t                  persist_ctrl;
  data_t                  tx_ctrl;
  data_t                  pt_ctrl;
  data_t                  ftfl_ctrl;
  data_t                  aps_ctrl;
  data_t                  aps_tx_value;
  data_t                  gcc_ctrl;
  data_t [MAX_TRAILS-1:0] trail_ctrl;

  // Write strobes, one per register
  logic                   wr_align_ctrl;
  logic                   wr_persist_ctrl;
  logic                   wr_tx_ctrl;
  logic                   wr_pt_ctrl;
  logic                   wr_ftfl_ctrl;
  logic                   wr_aps_ctrl;
  logic                   wr_aps_tx_value;
  logic                   wr_gcc_ctrl;
  logic  [MAX_TRAILS-1:0] wr_trail_ctrl;
  logic                   wr_align_sticky;
  logic                   wr_action_sticky;
  logic                   wr_chan_sticky;
  logic                   wr_event_sticky;
  logic                   wr_align_mask;
  logic                   wr_action_mask;
  logic                   wr_chan_mask;
  logic                   wr_event_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_ctrl   <= ALIGN_CTRL_RESET;
      persist_ctrl <= PERSIST_CTRL_RESET;
      tx_ctrl      <= TX_CTRL_RESET;
      pt_ctrl      <= PT_CTRL_RESET;
      ftfl_ctrl    <= FTFL_CTRL_RESET;
      aps_ctrl     <= APS_CTRL_RESET;
      aps_tx_value <= '0;
      gcc_ctrl     <= GCC_CTRL_RESET;
      for (int unsigned t = 0; t < MAX_TRAILS; t++) begin
        trail_ctrl[t] <= TRAIL_CTRL_RESET;
      end
    end else begin
      if (wr_align_ctrl) begin
        align_ctrl <= masked_write(align_ctrl, req_wdata, write_mask, ALIGN_CTRL_BITS);
      end
      if (wr_persist_ctrl) begin
        persist_ctrl <= masked_write(persist_ctrl, req_wdata, write_mask, PERSIST_CTRL_BITS);
      end
      if (wr_tx_ctrl) begin
        tx_ctrl <= masked_write(tx_ctrl, req_wdata, write_mask, TX_CTRL_BITS);
      end
      if (wr_pt_ctrl) begin
        pt_ctrl <= masked_write(pt_ctrl, req_wdata, write_mask, PT_CTRL_BITS);
      end
      // Registers of a missing feature or trail are never written, so synthesis keeps
      // their reset values as constants.
      if (CFG.ftfl && wr_ftfl_ctrl) begin
        ftfl_ctrl <= masked_write(ftfl_ctrl, req_wdata, write_mask, FTFL_CTRL_BITS);
      end
      if (CFG.aps && wr_aps_ctrl) begin
        aps_ctrl <= masked_write(aps_ctrl, req_wdata, write_mask, APS_CTRL_BITS);
      end
      if (CFG.aps && wr_aps_tx_value) begin
        aps_tx_value <= masked_write(aps_tx_value, req_wdata, write_mask, '1);
      end
      if (CFG.gcc && wr_gcc_ctrl) begin
        gcc_ctrl <= masked_write(gcc_ctrl, req_wdata, write_mask, GCC_CTRL_BITS);
      end
      for (int unsigned t = 0; t < TRAIL_COUNT; t++) begin
        if (wr_trail_ctrl[t]) begin
          trail_ctrl[t] <= masked_write(trail_ctrl[t], req_wdata, write_mask, TRAIL_CTRL_BITS);
        end
      end
    end
  end

  // CONTROL OUTPUT
  always_comb begin
    ctrl = '0;

    ctrl.persist.lof_frames = align_ctrl[11:0];
    ctrl.persist.lom_frames = align_ctrl[27:16];
    ctrl.persist.tti_persist = persist_ctrl[3:0];
    ctrl.persist.stat_persist = persist_ctrl[7:4];
    ctrl.persist.pt_persist = persist_ctrl[11:8];
    ctrl.persist.aps_persist = aps_ctrl[11:8];
    ctrl.persist.ftfl_persist = ftfl_ctrl[11:8];

    for (int unsigned t = 0; t < MAX_TRAILS; t++) begin
      ctrl.trail[t].mode       = trail_mode_e'(trail_ctrl[t][1:0]);
      ctrl.trail[t].tim_action = trail_ctrl[t][8];
      ctrl.trail[t].tx_stat    = trail_ctrl[t][14:12];
    end

    ctrl.chan.expected_pt  = pt_ctrl[7:0];
    ctrl.chan.ins_ftfl     = ftfl_ctrl[0];
    ctrl.chan.ins_aps      = aps_ctrl[0];
    ctrl.chan.aps_level    = aps_ctrl[6:4];
    ctrl.chan.aps_value    = aps_tx_value;
    ctrl.chan.ins_gcc1     = gcc_ctrl[0];
    ctrl.chan.ins_gcc2     = gcc_ctrl[1];
    ctrl.chan.gcc_idle     = gcc_ctrl[15:8];

    ctrl.tx.client_latency = tx_ctrl[3:0];
    ctrl.tx.maint          = maint_e'(tx_ctrl[5:4]);
    ctrl.tx.fec_pass       = tx_ctrl[8];
    ctrl.tx.sm_iae         = tx_ctrl[12];
  end

  // STATUS VIEWS
  data_t                  align_bits;
  data_t                  action_bits;
  data_t                  chan_set;
  data_t                  event_set;
  data_t [MAX_TRAILS-1:0] defect_bits;

  always_comb begin
    align_bits = '0;
    align_bits[0] = status.align.oof;
    align_bits[1] = status.align.lof;
    align_bits[2] = status.align.oom;
    align_bits[3] = status.align.lom;

    action_bits = '0;
    action_bits[0] = status.action.ais;
    action_bits[1] = status.action.signal_fail;
    action_bits[13:8] = status.action.tcm_remove;
    action_bits = action_bits & ACTION_BITS;

    for (int unsigned t = 0; t < MAX_TRAILS; t++) begin
      defect_bits[t] = '0;
      if (t < TRAIL_COUNT) begin
        defect_bits[t][7:0]  = status.raw[t];
        defect_bits[t][15:8] = status.correlated[t];
      end
    end

    chan_set = '0;
    chan_set[1] = events.chan.pt_change;
    chan_set[2] = events.chan.ftfl_change;
    chan_set[15:8] = events.chan.aps_change;
    chan_set[18:16] = events.chan.gcc_overflow;
    chan_set[22:20] = events.chan.gcc_underrun;

    event_set = '0;
    event_set[0] = events.tx.missing_rsp;
    event_set[1] = events.tx.unexpected_rsp;
    event_set[2] = events.counters_latched;
    event_set[3] = events.tx.latency_drop;
  end

  // STICKY BITS AND MASKS
  // The previous values reset to zero, so a status bit that is high as reset
  // ends sets its sticky bit in the first cycle. Every update is masked with
  // the implemented bits, so the flops of missing bits are constant and
  // removed by synthesis. The per-trail sticky and mask bits live in the
  // counter RAM of the trail engine.
  data_t align_prev;
  data_t action_prev;
  logic  plm_prev;

  data_t align_sticky;
  data_t action_sticky;
  data_t chan_sticky;
  data_t event_sticky;

  data_t align_mask;
  data_t action_mask;
  data_t chan_mask;
  data_t event_mask;

  data_t clear_bits;
  data_t chan_change;

  assign clear_bits = req_wdata & write_mask;

  always_comb begin
    chan_change = chan_set;
    chan_change[0] = status.chan.plm ^ plm_prev;
    chan_change = chan_change & CHAN_BITS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_prev    <= '0;
      action_prev   <= '0;
      plm_prev      <= 1'b0;
      align_sticky  <= '0;
      action_sticky <= '0;
      chan_sticky   <= '0;
      event_sticky  <= '0;
    end else begin
      align_prev <= align_bits;
      action_prev <= action_bits;
      plm_prev <= status.chan.plm;

      // A new set in the same cycle as a clear wins
      align_sticky <= ((align_sticky & ~(wr_align_sticky ? clear_bits : '0))
          | (align_bits ^ align_prev)) & ALIGN_BITS;
      action_sticky <= ((action_sticky & ~(wr_action_sticky ? clear_bits : '0))
          | (action_bits ^ action_prev)) & ACTION_BITS;
      chan_sticky <= ((chan_sticky & ~(wr_chan_sticky ? clear_bits : '0)) | chan_change)
          & CHAN_BITS;
      event_sticky <= ((event_sticky & ~(wr_event_sticky ? clear_bits : '0)) | event_set)
          & EVENT_BITS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_mask  <= '0;
      action_mask <= '0;
      chan_mask   <= '0;
      event_mask  <= '0;
    end else begin
      if (wr_align_mask) begin
        align_mask <= masked_write(align_mask, req_wdata, write_mask, ALIGN_BITS);
      end
      if (wr_action_mask) begin
        action_mask <= masked_write(action_mask, req_wdata, write_mask, ACTION_BITS);
      end
      if (wr_chan_mask) begin
        chan_mask <= masked_write(chan_mask, req_wdata, write_mask, CHAN_BITS);
      end
      if (wr_event_mask) begin
        event_mask <= masked_write(event_mask, req_wdata, write_mask, EVENT_BITS);
      end
    end
  end

  // INTERRUPT
  data_t irq_summary;

  always_comb begin
    irq_summary = '0;
    irq_summary[0] = |(align_sticky & align_mask);
    irq_summary[1] = |(action_sticky & action_mask);
    irq_summary[2] = |(chan_sticky & chan_mask);
    irq_summary[3] = |(event_sticky & event_mask);
    irq_summary[8+:MAX_TRAILS] = trail_irq & TRAILS_PRESENT;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |irq_summary;
    end
  end

  // ADDRESS DECODE
  // The whole decode and read mux works from the captured request, so the
  // path from the address flops to rsp_data has a full cycle.
  logic  [2:0] addr_index;  // trail, level or channel of an indexed register
  logic        trail_here;
  data_t       build_value;

  assign addr_index  = req_addr[4:2];
  assign trail_here  = 32'(addr_index) < TRAIL_COUNT;
  assign build_value = {25'd0, CFG.gcc, CFG.aps, CFG.ftfl, 1'b0, CFG.tcm_levels};

  // PER-TRAIL READ
  // One-hot selects and an AND-OR take the place of an indexed mux, and
  // trails the build lacks read as zero.
  logic  [MAX_TRAILS-1:0] trail_select;
  data_t                  trail_ctrl_read;
  data_t                  defect_read;

  always_comb begin
    trail_ctrl_read = '0;
    defect_read     = '0;
    for (int unsigned t = 0; t < TRAIL_COUNT; t++) begin
      trail_select[t] = addr_index == 3'(t);
      trail_ctrl_read = trail_ctrl_read | (trail_ctrl[t] & {APB_DATA_W{trail_select[t]}});
      defect_read     = defect_read | (defect_bits[t] & {APB_DATA_W{trail_select[t]}});
    end
    for (int unsigned t = TRAIL_COUNT; t < MAX_TRAILS; t++) begin
      trail_select[t] = 1'b0;
    end
  end

  always_comb begin
    logic mapped;
    logic present;
    logic writable;
    logic read_only;

    mapped           = 1'b1;
    present          = 1'b1;
    writable         = 1'b0;
    read_only        = 1'b1;
    dec_ram          = 1'b0;
    dec_counter      = 1'b0;
    dec_trail_reg    = 1'b0;
    dec_trail_field  = TRAIL_REG_STICKY;
    dec_rdata        = '0;

    wr_align_ctrl    = 1'b0;
    wr_persist_ctrl  = 1'b0;
    wr_tx_ctrl       = 1'b0;
    wr_pt_ctrl       = 1'b0;
    wr_ftfl_ctrl     = 1'b0;
    wr_aps_ctrl      = 1'b0;
    wr_aps_tx_value  = 1'b0;
    wr_gcc_ctrl      = 1'b0;
    wr_trail_ctrl    = '0;
    wr_align_sticky  = 1'b0;
    wr_action_sticky = 1'b0;
    wr_chan_sticky   = 1'b0;
    wr_event_sticky  = 1'b0;
    wr_align_mask    = 1'b0;
    wr_action_mask   = 1'b0;
    wr_chan_mask     = 1'b0;
    wr_event_mask    = 1'b0;

    if (req_addr[15:12] == ADDR_RAM_WINDOW[15:12]) begin
      dec_ram = 1'b1;
      read_only = 1'b0;
      present = (32'(req_addr[11:9]) < RAM_MACROS_MAX) &&
          ram_macro_present(CFG, 32'(req_addr[11:9]));
    end else if (req_addr[15:6] == ADDR_COUNT[15:6]) begin
      dec_counter = 1'b1;
      present     = 32'(req_addr[5:3]) < TRAIL_COUNT;
    end else if (req_addr[15:5] == ADDR_TRAIL_CTRL[15:5]) begin
      read_only = 1'b0;
      present = trail_here;
      dec_rdata = trail_ctrl_read;
      wr_trail_ctrl[addr_index] = 1'b1;
    end else if (req_addr[15:5] == ADDR_TIM_MASK[15:5]) begin
      read_only       = 1'b0;
      present         = trail_here;
      dec_trail_reg   = 1'b1;
      dec_trail_field = TRAIL_REG_TIM_MASK;
    end else if (req_addr[15:5] == ADDR_APS_STATUS[15:5]) begin
      present   = CFG.aps;
      dec_rdata = status.chan.aps[addr_index];
    end else if (req_addr[15:5] == ADDR_GCC_STATUS[15:5]) begin
      mapped = 32'(addr_index) < GCC_CHANNELS;
      present = CFG.gcc;
      dec_rdata = {
        status.chan.gcc_underruns[addr_index[1:0]], status.chan.gcc_overflows[addr_index[1:0]]
      };
    end else if (req_addr[15:5] == ADDR_DEFECT_STATUS[15:5]) begin
      present   = trail_here;
      dec_rdata = defect_read;
    end else if (req_addr[15:5] == ADDR_DEFECT_STICKY[15:5]) begin
      read_only       = 1'b0;
      present         = trail_here;
      dec_trail_reg   = 1'b1;
      dec_trail_field = TRAIL_REG_STICKY;
    end else if (req_addr[15:5] == ADDR_DEFECT_MASK[15:5]) begin
      read_only       = 1'b0;
      present         = trail_here;
      dec_trail_reg   = 1'b1;
      dec_trail_field = TRAIL_REG_MASK;
    end else begin
      case ({
        req_addr[15:2], 2'b00
      })
        ADDR_ID:                dec_rdata = ID_VALUE;
        ADDR_BUILD:             dec_rdata = build_value;
        ADDR_ALIGN_CTRL: begin
          read_only     = 1'b0;
          dec_rdata     = align_ctrl;
          wr_align_ctrl = 1'b1;
        end
        ADDR_PERSIST_CTRL: begin
          read_only       = 1'b0;
          dec_rdata       = persist_ctrl;
          wr_persist_ctrl = 1'b1;
        end
        ADDR_TX_CTRL: begin
          read_only  = 1'b0;
          dec_rdata  = tx_ctrl;
          wr_tx_ctrl = 1'b1;
        end
        ADDR_PT_CTRL: begin
          read_only  = 1'b0;
          dec_rdata  = pt_ctrl;
          wr_pt_ctrl = 1'b1;
        end
        ADDR_FTFL_CTRL: begin
          read_only    = 1'b0;
          present      = CFG.ftfl;
          dec_rdata    = ftfl_ctrl;
          wr_ftfl_ctrl = 1'b1;
        end
        ADDR_APS_CTRL: begin
          read_only   = 1'b0;
          present     = CFG.aps;
          dec_rdata   = aps_ctrl;
          wr_aps_ctrl = 1'b1;
        end
        ADDR_APS_TX_VALUE: begin
          read_only       = 1'b0;
          present         = CFG.aps;
          dec_rdata       = aps_tx_value;
          wr_aps_tx_value = 1'b1;
        end
        ADDR_GCC_CTRL: begin
          read_only   = 1'b0;
          present     = CFG.gcc;
          dec_rdata   = gcc_ctrl;
          wr_gcc_ctrl = 1'b1;
        end
        ADDR_ALIGN_STATUS:      dec_rdata = align_bits;
        ADDR_ACTION_STATUS:     dec_rdata = action_bits;
        ADDR_PT_STATUS:         dec_rdata = {23'd0, status.chan.plm, status.chan.accepted_pt};
        ADDR_FTFL_STATUS: begin
          present   = CFG.ftfl;
          dec_rdata = {16'd0, status.chan.ftfl_bwd, status.chan.ftfl_fwd};
        end
        ADDR_TX_STATUS:         dec_rdata = {28'd0, status.tx_latency};
        ADDR_ALIGN_STICKY: begin
          read_only       = 1'b0;
          dec_rdata       = align_sticky;
          wr_align_sticky = 1'b1;
        end
        ADDR_ACTION_STICKY: begin
          read_only        = 1'b0;
          dec_rdata        = action_sticky;
          wr_action_sticky = 1'b1;
        end
        ADDR_CHAN_STICKY: begin
          read_only      = 1'b0;
          dec_rdata      = chan_sticky;
          wr_chan_sticky = 1'b1;
        end
        ADDR_EVENT_STICKY: begin
          read_only       = 1'b0;
          dec_rdata       = event_sticky;
          wr_event_sticky = 1'b1;
        end
        ADDR_ALIGN_MASK: begin
          read_only     = 1'b0;
          dec_rdata     = align_mask;
          wr_align_mask = 1'b1;
        end
        ADDR_ACTION_MASK: begin
          read_only      = 1'b0;
          dec_rdata      = action_mask;
          wr_action_mask = 1'b1;
        end
        ADDR_CHAN_MASK: begin
          read_only    = 1'b0;
          dec_rdata    = chan_mask;
          wr_chan_mask = 1'b1;
        end
        ADDR_EVENT_MASK: begin
          read_only     = 1'b0;
          dec_rdata     = event_mask;
          wr_event_mask = 1'b1;
        end
        ADDR_IRQ_SUMMARY:       dec_rdata = irq_summary;
        ADDR_FEC_CORRECTED:     dec_rdata = status.fec_corrected;
        ADDR_FEC_UNCORRECTABLE: dec_rdata = status.fec_uncorrectable;
        default:                mapped = 1'b0;
      endcase
    end

    dec_error        = !mapped || !present || (req_write && read_only);
    writable         = decoding && req_write && !dec_error;

    wr_align_ctrl    = wr_align_ctrl && writable;
    wr_persist_ctrl  = wr_persist_ctrl && writable;
    wr_tx_ctrl       = wr_tx_ctrl && writable;
    wr_pt_ctrl       = wr_pt_ctrl && writable;
    wr_ftfl_ctrl     = wr_ftfl_ctrl && writable;
    wr_aps_ctrl      = wr_aps_ctrl && writable;
    wr_aps_tx_value  = wr_aps_tx_value && writable;
    wr_gcc_ctrl      = wr_gcc_ctrl && writable;
    wr_trail_ctrl    = wr_trail_ctrl & {MAX_TRAILS{writable}};
    wr_align_sticky  = wr_align_sticky && writable;
    wr_action_sticky = wr_action_sticky && writable;
    wr_chan_sticky   = wr_chan_sticky && writable;
    wr_event_sticky  = wr_event_sticky && writable;
    wr_align_mask    = wr_align_mask && writable;
    wr_action_mask   = wr_action_mask && writable;
    wr_chan_mask     = wr_chan_mask && writable;
    wr_event_mask    = wr_event_mask && writable;

    if (dec_error) begin
      dec_rdata = '0;
    end
  end

  // SHARED RAM
  ram_req_t apb_ram_req;
  ram_rsp_t apb_ram_rsp;

  bdo_ram_arb #(
      .CFG      (CFG),
      .ram_req_t(ram_req_t),
      .ram_rsp_t(ram_rsp_t)
  ) u_ram_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .trail_req(trail_ram_req),
      .trail_rsp(trail_ram_rsp),
      .chan_req (chan_ram_req),
      .chan_rsp (chan_ram_rsp),
      .tx_req   (tx_ram_req),
      .tx_rsp   (tx_ram_rsp),
      .apb_req  (apb_ram_req),
      .apb_rsp  (apb_ram_rsp),
      .ready    (ram_ready)
  );

  // RAM WINDOW SEQUENCER
  // A word is four byte accesses, lane 0 first. Reads return in grant order,
  // so a receive counter places each byte.
  localparam int unsigned LANE_W = $clog2(LANES);

  logic [  LANE_W:0] issue_lane;  // LANES when every byte is issued
  logic [LANE_W-1:0] return_lane;
  logic              lane_wanted;
  logic              lane_done;
  logic              last_issue;
  logic              last_return;

  assign lane_wanted = !issue_lane[LANE_W] && (!req_write || req_strb[issue_lane[LANE_W-1:0]]);
  assign lane_done   = !issue_lane[LANE_W] && (!lane_wanted || apb_ram_rsp.grant);
  assign last_issue  = lane_done && (issue_lane == (LANE_W + 1)'(LANES - 1));
  assign last_return = apb_ram_rsp.rvalid && (return_lane == LANE_W'(LANES - 1));

  always_comb begin
    apb_ram_req       = '0;
    apb_ram_req.valid = (apb_state == APB_RAM) && lane_wanted;
    apb_ram_req.write = req_write;
    apb_ram_req.addr  = {req_addr[RAM_ADDR_W-1:LANE_W], issue_lane[LANE_W-1:0]};
    apb_ram_req.wdata = req_wdata[{issue_lane[LANE_W-1:0], 3'b000}+:8];
  end

  // APB TRANSFER SEQUENCE
  logic             access;
  logic             counter_request;
  trail_reg_e       trail_field;
  logic       [7:0] trail_field_bits;
  logic       [7:0] trail_rdata;

  assign trail_field_bits = (trail_field == TRAIL_REG_TIM_MASK) ? TIM_MASK_FIELD_BITS
      : DEFECT_FIELD_BITS;
  assign trail_rdata = trail_reg_rsp.rdata & trail_field_bits;

  assign access = apb_req.psel && apb_req.penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state       <= APB_IDLE;
      req_write       <= 1'b0;
      req_addr        <= '0;
      req_wdata       <= '0;
      req_strb        <= '0;
      rsp_data        <= '0;
      rsp_error       <= 1'b0;
      issue_lane      <= '0;
      return_lane     <= '0;
      counter_request <= 1'b0;
      trail_field     <= TRAIL_REG_STICKY;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if (access) begin
            apb_state <= APB_DECODE;
            req_write <= apb_req.pwrite;
            req_addr  <= apb_req.paddr;
            req_wdata <= apb_req.pwdata;
            req_strb  <= apb_req.pwrite ? apb_req.pstrb : '0;
          end
        end

        APB_DECODE: begin
          rsp_data    <= dec_rdata;
          rsp_error   <= dec_error;
          issue_lane  <= '0;
          return_lane <= '0;
          if (dec_error) begin
            apb_state <= APB_RESPOND;
          end else if (dec_ram) begin
            apb_state <= APB_RAM;
          end else if (dec_counter) begin
            apb_state       <= APB_COUNTER;
            counter_request <= 1'b1;
          end else if (dec_trail_reg) begin
            apb_state   <= APB_TRAIL;
            trail_field <= dec_trail_field;
          end else begin
            apb_state <= APB_RESPOND;
          end
        end

        APB_RAM: begin
          if (lane_done) begin
            issue_lane <= issue_lane + 1'b1;
          end
          if (apb_ram_rsp.rvalid) begin
            rsp_data[{return_lane, 3'b000}+:8] <= apb_ram_rsp.rdata;
            return_lane                        <= return_lane + 1'b1;
          end
          if (req_write ? last_issue : last_return) begin
            apb_state <= APB_RESPOND;
          end
        end

        APB_COUNTER: begin
          if (cnt_rd_rsp.valid) begin
            apb_state       <= APB_RESPOND;
            counter_request <= 1'b0;
            rsp_data        <= data_t'(cnt_rd_rsp.data);
          end
        end

        APB_TRAIL: begin
          if (trail_reg_rsp.done) begin
            apb_state <= APB_RESPOND;
            rsp_data  <= req_write ? '0 : data_t'(trail_rdata);
          end
        end

        APB_RESPOND: begin
          apb_state <= APB_IDLE;
          rsp_data  <= '0;
          rsp_error <= 1'b0;
        end

        default: apb_state <= APB_IDLE;
      endcase
    end
  end

  always_comb begin
    apb_rsp         = '0;
    apb_rsp.pready  = apb_state == APB_RESPOND;
    apb_rsp.prdata  = (apb_state == APB_RESPOND) ? rsp_data : '0;
    apb_rsp.pslverr = (apb_state == APB_RESPOND) && rsp_error;
  end

  // COUNTER READ
  // The request is held until the trail engine answers, and it names the
  // trail and end in the latched bank.
  always_comb begin
    cnt_rd_req       = '0;
    cnt_rd_req.valid = counter_request;
    cnt_rd_req.index = (CNT_ADDR_W - 1)'(req_addr[5:2]);
  end

  // SLOT-HELD REGISTERS
  // The request is held until the trail engine commits the write or returns
  // the read data. A sticky write names the bits to clear, and a mask write
  // the bits written with their new values. Reads carry no bits, because the
  // strobes of a read are zero.
  logic [7:0] trail_lanes;

  assign trail_lanes = write_mask[7:0] & trail_field_bits;

  always_comb begin
    trail_reg_req       = '0;
    trail_reg_req.valid = apb_state == APB_TRAIL;
    trail_reg_req.write = req_write;
    trail_reg_req.trail = trail_t'(addr_index);
    trail_reg_req.field = trail_field;
    if (trail_field == TRAIL_REG_STICKY) begin
      trail_reg_req.bits = req_wdata[7:0] & trail_lanes;
    end else begin
      trail_reg_req.bits  = trail_lanes;
      trail_reg_req.wdata = req_wdata[7:0] & trail_lanes;
    end
  end

  // Bits that no register shows
  logic unused_inputs;
  assign unused_inputs = ^{apb_req.pprot, req_addr[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ready_in_access :
  assert property (apb_rsp.pready |-> apb_req.psel && apb_req.penable)
  else $error("PREADY outside an APB access phase");

  a_ready_one_cycle :
  assert property (apb_rsp.pready |=> !apb_rsp.pready)
  else $error("PREADY high for two cycles");

  a_error_with_ready :
  assert property (apb_rsp.pslverr |-> apb_rsp.pready)
  else $error("PSLVERR without PREADY");

  a_rdata_with_ready :
  assert property (!apb_rsp.pready |-> apb_rsp.prdata == '0)
  else $error("PRDATA not zero without PREADY");

  a_request_stable :
  assert property (access && !apb_rsp.pready && apb_state != APB_IDLE
                   |-> apb_req.paddr == req_addr && apb_req.pwrite == req_write)
  else $error("APB master changed the transfer during its access phase");

  a_counter_held :
  assert property (cnt_rd_req.valid && !cnt_rd_rsp.valid |=> cnt_rd_req.valid && $stable(
      cnt_rd_req.index
  ))
  else $error("counter read request dropped before its answer");

  a_counter_answer_requested :
  assert property (cnt_rd_rsp.valid |-> cnt_rd_req.valid)
  else $error("counter answer without a request");

  a_ram_window_present :
  assert property (apb_ram_req.valid |-> dec_ram && !rsp_error)
  else $error("APB RAM request outside a present RAM-window word");

  a_sticky_set_wins :
  assert property (wr_align_sticky |=> (align_sticky & $past(
      align_bits ^ align_prev
  )) == $past(
      align_bits ^ align_prev
  ))
  else $error("sticky clear overrode a new set");

  a_irq_follows_summary :
  assert property (irq == $past(|irq_summary))
  else $error("irq does not follow the masked sticky bits");

  a_trail_reg_held :
  assert property (trail_reg_req.valid && !trail_reg_rsp.done |=> trail_reg_req.valid && $stable(
      trail_reg_req
  ))
  else $error("slot-held register request changed before its commit");

  a_trail_reg_done_requested :
  assert property (trail_reg_rsp.done |-> trail_reg_req.valid)
  else $error("slot-held register answer without a request");

  a_trail_reg_released :
  assert property (trail_reg_rsp.done |=> !trail_reg_req.valid)
  else $error("slot-held register request held past its commit");

  a_trail_reg_present :
  assert property (trail_reg_req.valid |-> TRAILS_PRESENT[trail_reg_req.trail])
  else $error("slot-held register request for a missing trail");

  a_trail_reg_ready_after_done :
  assert property (apb_rsp.pready && dec_trail_reg && !apb_rsp.pslverr |-> $past(
      trail_reg_rsp.done
  ))
  else $error("slot-held register completed before the trail engine's commit");

  for (genvar t = TRAIL_COUNT; t < MAX_TRAILS; t++) begin : g_absent_trail
    a_absent_trail_constant :
    assert property (trail_ctrl[t] == TRAIL_CTRL_RESET)
    else $error("register of a missing trail changed");
  end
`endif

endmodule
