// APB4 register block of the OTL4.4 multilane block, with the lane error counter RAM.

module bdo_otl_regs
  import bdo_otl_pkg::*;
#(
    parameter bdo_otl_cfg_t CFG = BDO_OTL_CFG_DEFAULT,
    parameter type apb_req_t = bdo_pkg::apb_req_t,
    parameter type apb_rsp_t = bdo_pkg::apb_rsp_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  apb_req_t                          apb_req,
    output apb_rsp_t                          apb_rsp,
    output otl_ctrl_t                         ctrl,
    input  lane_status_t      [OTL_LANES-1:0] lane_status,
    input  lane_errors_t      [OTL_LANES-1:0] lane_errors,
    input  skew_t             [OTL_LANES-1:0] skew,
    input  otl_block_status_t                 block_status,
    input  otl_tx_events_t                    tx_events,
    input  logic                              one_second,
    output logic                              irq
);

  localparam int unsigned DATA_W = bdo_pkg::APB_DATA_W;
  localparam int unsigned ADDR_W = bdo_pkg::APB_ADDR_W;
  localparam int unsigned STRB_W = DATA_W / 8;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // COUNTER RAM GEOMETRY
  // Row kind * 20 + position holds one counter, FAS first, then LLM and MFAS.
  localparam int unsigned ERROR_KINDS = 3;
  localparam int unsigned COUNTERS = ERROR_KINDS * OTL_LANES;  // 60
  localparam int unsigned COUNT_ROWS = 64;
  localparam int unsigned ROW_W = $clog2(COUNT_ROWS);
  localparam int unsigned RAM_W = 20;
  localparam int unsigned COUNT_BITS = 32'(CFG.error_count_bits);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [RAM_W-1:0] count_t;

  localparam count_t COUNT_MAX = count_t'((64'd1 << COUNT_BITS) - 64'd1);
  localparam row_t LAST_COUNTER = row_t'(COUNTERS - 1);

  if (COUNT_BITS < 8 || COUNT_BITS > RAM_W) begin : g_bad_count_bits
    $error("bdo_otl_regs: error_count_bits %0d is outside 8 to 20", COUNT_BITS);
  end

  // REGISTER OFFSETS
  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_BUILD = 16'h0004;
  localparam addr_t ADDR_FRAME_CTRL = 16'h0100;
  localparam addr_t ADDR_LANE_CTRL = 16'h0104;
  localparam addr_t ADDR_ALIGN_CTRL = 16'h0108;
  localparam addr_t ADDR_LLM_CTRL = 16'h010C;
  localparam addr_t ADDR_TX_CTRL = 16'h0110;
  localparam addr_t ADDR_BLOCK_STATUS = 16'h0200;
  localparam addr_t ADDR_LANE_STATUS = 16'h0280;  // + 4p
  localparam addr_t ADDR_LANE_SKEW = 16'h0300;  // + 4p
  localparam addr_t ADDR_BLOCK_STICKY = 16'h0400;
  localparam addr_t ADDR_BLOCK_MASK = 16'h0480;
  localparam addr_t ADDR_LANE_STICKY = 16'h0500;  // + 4p
  localparam addr_t ADDR_LANE_MASK = 16'h0580;
  localparam addr_t ADDR_IRQ_SUMMARY = 16'h0600;
  localparam addr_t ADDR_FAS_COUNT = 16'h0800;  // + 4p, then LLM and MFAS at + 0x80 each

  localparam data_t ID_VALUE = 32'hBD01_0101;
  localparam data_t BUILD_VALUE = {
    22'd0, CFG.llm_insert, CFG.llm_restore, 3'd0, CFG.error_count_bits
  };

  // RESET VALUES AND IMPLEMENTED BITS
  localparam data_t FRAME_CTRL_RESET = data_t'(FRAME_PERIOD_DEFAULT);
  localparam data_t FRAME_CTRL_BITS = 32'h0000_03FF;
  localparam data_t LANE_CTRL_RESET = {
    4'd0, 12'(INTEGRATION_DEFAULT), 4'd0, 12'(INTEGRATION_DEFAULT)
  };
  localparam data_t LANE_CTRL_BITS = 32'h0FFF_0FFF;
  localparam int unsigned HIGH_SKEW_DEFAULT = 63;  // lane words, 180 ns
  localparam data_t ALIGN_CTRL_RESET = {
    8'd0, 8'(HIGH_SKEW_DEFAULT), 4'd0, 12'(INTEGRATION_DEFAULT)
  };
  localparam data_t ALIGN_CTRL_BITS = 32'h00FF_0FFF;
  localparam data_t LLM_CTRL_RESET = {30'd0, CFG.llm_insert, CFG.llm_restore};
  localparam data_t LLM_CTRL_BITS = 32'h0000_0003;
  localparam data_t TX_CTRL_RESET = 32'h0000_0000;
  localparam data_t TX_CTRL_BITS = 32'h0000_003F;

  localparam int unsigned LANE_ALARMS = 6;
  localparam data_t BLOCK_BITS = 32'h0001_070F;

  typedef logic [LANE_ALARMS-1:0] alarms_t;

  // APB TRANSFER STATE
  typedef enum logic [2:0] {
    APB_IDLE,
    APB_DECODE,
    APB_COUNT_READ,
    APB_COUNT_DATA,
    APB_RESPOND
  } apb_state_e;

  apb_state_e              apb_state;
  logic                    req_write;
  addr_t                   req_addr;
  data_t                   req_wdata;
  logic       [STRB_W-1:0] req_strb;
  data_t                   rsp_data;
  logic                    rsp_error;

  logic                    access;
  logic                    decoding;
  data_t                   write_mask;
  data_t                   clear_bits;

  assign access   = apb_req.psel && apb_req.penable;
  assign decoding = apb_state == APB_DECODE;

  always_comb begin
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      write_mask[8*lane+:8] = {8{req_strb[lane]}};
    end
  end

  assign clear_bits = req_wdata & write_mask;

  function automatic data_t masked_write(input data_t current, input data_t wdata,
                                         input data_t lanes, input data_t bits);
    return ((current & ~lanes) | (wdata & lanes)) & bits;
  endfunction

  // Write strobes, valid in APB_DECODE
  logic                  wr_frame_ctrl;
  logic                  wr_lane_ctrl;
  logic                  wr_align_ctrl;
  logic                  wr_llm_ctrl;
  logic                  wr_tx_ctrl;
  logic                  wr_block_sticky;
  logic                  wr_block_mask;
  logic  [OTL_LANES-1:0] wr_lane_sticky;
  logic                  wr_lane_mask;

  // CONFIGURATION REGISTERS
  data_t                 frame_ctrl;
  data_t                 lane_ctrl;
  data_t                 align_ctrl;
  data_t                 llm_ctrl;
  data_t                 tx_ctrl;

  // A write that would leave a zero frame period is refused
  data_t                 frame_ctrl_written;
  logic                  zero_period;

  assign frame_ctrl_written = masked_write(frame_ctrl, req_wdata, write_mask, FRAME_CTRL_BITS);
  assign zero_period        = frame_ctrl_written[9:0] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_ctrl <= FRAME_CTRL_RESET;
      lane_ctrl  <= LANE_CTRL_RESET;
      align_ctrl <= ALIGN_CTRL_RESET;
      llm_ctrl   <= LLM_CTRL_RESET;
      tx_ctrl    <= TX_CTRL_RESET;
    end else begin
      if (wr_frame_ctrl) begin
        frame_ctrl <= frame_ctrl_written;
      end
      if (wr_lane_ctrl) begin
        lane_ctrl <= masked_write(lane_ctrl, req_wdata, write_mask, LANE_CTRL_BITS);
      end
      if (wr_align_ctrl) begin
        align_ctrl <= masked_write(align_ctrl, req_wdata, write_mask, ALIGN_CTRL_BITS);
      end
      if (wr_llm_ctrl) begin
        llm_ctrl <= masked_write(llm_ctrl, req_wdata, write_mask, LLM_CTRL_BITS);
      end
      if (wr_tx_ctrl) begin
        tx_ctrl <= masked_write(tx_ctrl, req_wdata, write_mask, TX_CTRL_BITS);
      end
    end
  end

  // CONTROL OUTPUT
  always_comb begin
    ctrl                 = '0;
    ctrl.frame_period    = frame_ctrl[9:0];
    ctrl.lof_periods     = lane_ctrl[11:0];
    ctrl.lor_periods     = lane_ctrl[27:16];
    ctrl.lol_periods     = align_ctrl[11:0];
    ctrl.high_skew_words = align_ctrl[23:16];
    ctrl.llm_restore     = llm_ctrl[0];
    ctrl.llm_insert      = llm_ctrl[1];
    ctrl.tx_latency      = tx_ctrl[5:0];
  end

  // STATUS VIEWS
  alarms_t [OTL_LANES-1:0] lane_alarms;
  data_t                   block_bits;

  always_comb begin
    for (int unsigned p = 0; p < OTL_LANES; p++) begin
      lane_alarms[p] = {
        lane_status[p].oomfas,
        lane_status[p].oollm,
        lane_status[p].lor,
        lane_status[p].oor,
        lane_status[p].lof,
        lane_status[p].oof
      };
    end

    block_bits    = '0;
    block_bits[0] = block_status.aligned;
    block_bits[1] = block_status.ool;
    block_bits[2] = block_status.lol;
    block_bits[3] = block_status.high_skew;
  end

  // STICKY BITS AND MASKS
  // The previous values reset to zero, so a status bit that is high as reset
  // ends sets its sticky bit in the first cycle.
  alarms_t [OTL_LANES-1:0] lane_prev;
  alarms_t [OTL_LANES-1:0] lane_sticky;
  alarms_t                 lane_mask;
  data_t                   block_prev;
  data_t                   block_sticky;
  data_t                   block_mask;
  data_t                   block_set;
  logic                    latch;

  always_comb begin
    block_set     = block_bits ^ block_prev;
    block_set[8]  = tx_events.missing;
    block_set[9]  = tx_events.unexpected;
    block_set[10] = tx_events.sof_error;
    block_set[16] = latch;
    block_set     = block_set & BLOCK_BITS;
  end

  // A new set in the same cycle as a clear wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_prev    <= '0;
      lane_sticky  <= '0;
      block_prev   <= '0;
      block_sticky <= '0;
    end else begin
      for (int unsigned p = 0; p < OTL_LANES; p++) begin
        lane_prev[p] <= lane_alarms[p];
        lane_sticky[p] <= (lane_sticky[p] & ~(wr_lane_sticky[p] ? alarms_t'(clear_bits) : '0))
            | (lane_alarms[p] ^ lane_prev[p]);
      end
      block_prev   <= block_bits;
      block_sticky <= (block_sticky & ~(wr_block_sticky ? clear_bits : '0)) | block_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_mask  <= '0;
      block_mask <= '0;
    end else begin
      if (wr_lane_mask) begin
        lane_mask <= alarms_t'(
            masked_write(data_t'(lane_mask), req_wdata, write_mask, data_t'({LANE_ALARMS{1'b1}})));
      end
      if (wr_block_mask) begin
        block_mask <= masked_write(block_mask, req_wdata, write_mask, BLOCK_BITS);
      end
    end
  end

  // INTERRUPT
  logic  [OTL_LANES-1:0] lane_summary;
  logic                  block_summary;
  data_t                 irq_summary;

  always_comb begin
    for (int unsigned p = 0; p < OTL_LANES; p++) begin
      lane_summary[p] = |(lane_sticky[p] & lane_mask);
    end
    block_summary = |(block_sticky & block_mask);

    irq_summary = '0;
    irq_summary[OTL_LANES-1:0] = lane_summary;
    irq_summary[24] = block_summary;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |irq_summary;
    end
  end

  // PENDING PULSE COUNTS
  // A count is taken at most 184 cycles after the previous take or latch (a
  // pass over 60 waiting rows, the latch and its walk). That is far less than
  // a lane frame, so a position meets at most one lane frame check in that
  // time. Up to 4 stopped periods can come before a good check and 5 after it
  // until OOF, and that lane frame's LLM and MFAS are still read, so a count
  // can reach 10.
  localparam int unsigned PENDING_MAX = (BAD_LANE_FRAMES - 1) + BAD_LANE_FRAMES + 1;
  localparam int unsigned PENDING_W = $clog2(PENDING_MAX + 1);

  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [RAM_W:0] count_sum_t;

  localparam pending_t PENDING_FULL = '1;

  function automatic count_t count_add(input count_t count, input pending_t pulses);
    count_sum_t sum;
    sum = count_sum_t'(count) + count_sum_t'(pulses);
    return (sum >= count_sum_t'(COUNT_MAX)) ? COUNT_MAX : count_t'(sum);
  endfunction

  // COUNTER LATCH AND CLEAR WALK
  // After reset the walk zeroes both banks, and after each latch only the
  // bank that starts to accumulate. A strobe waits for a running walk.
  logic                    strobe_pending;
  logic                    acc_bank;  // bank that counts, the other holds the latched values
  logic                    walk_active;
  logic                    walk_both;
  row_t                    walk_row;
  logic                    reset_walk;
  pending_t [COUNTERS-1:0] pending;
  pending_t [COUNTERS-1:0] pending_next;
  pending_t [COUNTERS-1:0] carry;  // pulses that the latched RAM rows lack
  logic     [COUNTERS-1:0] arrivals;
  logic     [COUNTERS-1:0] served;

  assign reset_walk = walk_active && walk_both;
  assign latch      = strobe_pending && !walk_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_pending <= 1'b0;
      acc_bank       <= 1'b0;
      walk_active    <= 1'b1;
      walk_both      <= 1'b1;
      walk_row       <= '0;
    end else begin
      strobe_pending <= (strobe_pending && !latch) || one_second;
      if (latch) begin
        acc_bank    <= !acc_bank;
        walk_active <= 1'b1;
      end else if (walk_active) begin
        walk_row <= walk_row + 1'b1;
        if (walk_row == row_t'(COUNT_ROWS - 1)) begin
          walk_active <= 1'b0;
          walk_both   <= 1'b0;
        end
      end
    end
  end

  // PENDING EVENTS
  // Pulses wait in their count until the scanner adds it to the accumulating
  // bank. At the latch the counts move to the carry, which the counter read
  // adds to the latched values, so the latch needs no drain.
  always_comb begin
    for (int unsigned p = 0; p < OTL_LANES; p++) begin
      arrivals[p]             = lane_errors[p].fas;
      arrivals[OTL_LANES+p]   = lane_errors[p].llm;
      arrivals[2*OTL_LANES+p] = lane_errors[p].mfas;
    end
  end

  always_comb begin
    for (int unsigned row = 0; row < COUNTERS; row++) begin
      pending_next[row] = served[row] ? '0 : pending[row];
      if (arrivals[row] && pending_next[row] != PENDING_FULL) begin
        pending_next[row] = pending_next[row] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      carry   <= '0;
    end else if (latch) begin
      pending <= '0;
      carry   <= pending_next;
    end else begin
      pending <= pending_next;
    end
  end

  // SCANNER
  // One read-modify-write at a time on the accumulating bank, read in one
  // cycle and written in the next. The scanner holds during a walk and starts
  // nothing in the latch cycle, so its last write lands before the banks swap
  // and a counter read never meets it. The count is taken and cleared in the
  // write cycle, while scan_row still names the row, so a pulse that comes
  // during the read is added too.
  row_t     scan_row;
  logic     scan_start;
  logic     rmw_write;
  pending_t scan_pulses;

  assign scan_start  = pending[scan_row] != '0 && !rmw_write && !walk_active && !latch;
  assign scan_pulses = pending[scan_row];

  always_comb begin
    served = '0;
    served[scan_row] = rmw_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row  <= '0;
      rmw_write <= 1'b0;
    end else begin
      rmw_write <= scan_start;
      if (!scan_start) begin
        scan_row <= (scan_row == LAST_COUNTER) ? '0 : scan_row + 1'b1;
      end
    end
  end

  // COUNTER BANKS
  logic           count_issue;  // APB read of the latched bank
  row_t           count_row;
  logic           count_bank;
  pending_t       count_carry;
  logic     [1:0] bank_ce;
  logic     [1:0] bank_we;
  row_t     [1:0] bank_addr;
  count_t   [1:0] bank_wdata;
  count_t   [1:0] bank_rdata;
  count_t         acc_rdata;
  count_t         acc_next;
  count_t         latched_rdata;
  count_t         latched_value;

  assign acc_rdata = bank_rdata[acc_bank];
  assign acc_next  = count_add(acc_rdata, scan_pulses);

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (acc_bank == 1'(bank)) begin
        bank_ce[bank]    = walk_active || scan_start || rmw_write;
        bank_we[bank]    = walk_active || rmw_write;
        bank_addr[bank]  = walk_active ? walk_row : scan_row;
        bank_wdata[bank] = walk_active ? '0 : acc_next;
      end else begin
        bank_ce[bank]    = reset_walk || count_issue;
        bank_we[bank]    = reset_walk;
        bank_addr[bank]  = reset_walk ? walk_row : count_row;
        bank_wdata[bank] = '0;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    bdo_ram_sp #(
        .WIDTH(RAM_W),
        .DEPTH(COUNT_ROWS)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_ce[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  assign latched_rdata = bank_rdata[count_bank];
  assign latched_value = count_add(latched_rdata, count_carry);

  // ADDRESS DECODE
  // The decode and read mux work from the captured request, so the path from
  // the address flops to rsp_data has a full cycle.
  localparam int unsigned POSITION_W = $clog2(OTL_LANES);

  logic    [POSITION_W-1:0] position;
  logic    [ OTL_LANES-1:0] position_select;
  logic                     position_here;
  logic    [           1:0] count_kind;
  row_t                     dec_count_row;
  alarms_t                  position_alarms;
  alarms_t                  position_sticky;
  lane_t                    position_number;
  logic                     position_valid;
  skew_t                    position_skew;
  logic    [ OTL_LANES-1:0] number_select;

  assign position      = req_addr[POSITION_W+1:2];
  assign position_here = 32'(position) < OTL_LANES;
  assign count_kind    = req_addr[8:7];
  assign dec_count_row = row_t'(OTL_LANES * 32'(count_kind) + 32'(position));

  // One-hot selects and an AND-OR take the place of indexed muxes
  always_comb begin
    position_alarms = '0;
    position_sticky = '0;
    position_number = '0;
    position_valid  = 1'b0;
    for (int unsigned p = 0; p < OTL_LANES; p++) begin
      position_select[p] = position == POSITION_W'(p);
      position_alarms = position_alarms | (lane_alarms[p] & {LANE_ALARMS{position_select[p]}});
      position_sticky = position_sticky | (lane_sticky[p] & {LANE_ALARMS{position_select[p]}});
      position_number = position_number |
          (lane_status[p].number & {$bits(lane_t) {position_select[p]}});
      position_valid = position_valid
          | (!lane_status[p].oof && !lane_status[p].oor && position_select[p]);
    end

    position_skew = '0;
    for (int unsigned lane = 0; lane < OTL_LANES; lane++) begin
      number_select[lane] = position_valid && position_number == lane_t'(lane);
      position_skew = position_skew | (skew[lane] & {$bits(skew_t) {number_select[lane]}});
    end
  end

  logic  dec_error;
  logic  dec_counter;
  data_t dec_rdata;

  always_comb begin
    logic mapped;
    logic writable;
    logic read_only;
    logic refused;

    mapped          = 1'b1;
    writable        = 1'b0;
    read_only       = 1'b1;
    refused         = 1'b0;
    dec_counter     = 1'b0;
    dec_rdata       = '0;

    wr_frame_ctrl   = 1'b0;
    wr_lane_ctrl    = 1'b0;
    wr_align_ctrl   = 1'b0;
    wr_llm_ctrl     = 1'b0;
    wr_tx_ctrl      = 1'b0;
    wr_block_sticky = 1'b0;
    wr_block_mask   = 1'b0;
    wr_lane_sticky  = '0;
    wr_lane_mask    = 1'b0;

    if (req_addr[15:7] == ADDR_LANE_STATUS[15:7]) begin
      mapped          = position_here;
      dec_rdata[5:0]  = position_alarms;
      dec_rdata[7]    = !position_alarms[0];
      dec_rdata[12:8] = position_valid ? position_number : '0;
      dec_rdata[15]   = position_valid;
    end else if (req_addr[15:7] == ADDR_LANE_SKEW[15:7]) begin
      mapped         = position_here;
      dec_rdata[7:0] = position_skew;
    end else if (req_addr[15:7] == ADDR_LANE_STICKY[15:7]) begin
      mapped = position_here;
      read_only = 1'b0;
      dec_rdata[5:0] = position_sticky;
      wr_lane_sticky = position_select;
    end else if (req_addr[15:9] == ADDR_FAS_COUNT[15:9]) begin
      mapped      = position_here && count_kind < 2'(ERROR_KINDS);
      dec_counter = 1'b1;
    end else begin
      case ({
        req_addr[15:2], 2'b00
      })
        ADDR_ID:           dec_rdata = ID_VALUE;
        ADDR_BUILD:        dec_rdata = BUILD_VALUE;
        ADDR_FRAME_CTRL: begin
          read_only     = 1'b0;
          refused       = zero_period;
          dec_rdata     = frame_ctrl;
          wr_frame_ctrl = 1'b1;
        end
        ADDR_LANE_CTRL: begin
          read_only    = 1'b0;
          dec_rdata    = lane_ctrl;
          wr_lane_ctrl = 1'b1;
        end
        ADDR_ALIGN_CTRL: begin
          read_only     = 1'b0;
          dec_rdata     = align_ctrl;
          wr_align_ctrl = 1'b1;
        end
        ADDR_LLM_CTRL: begin
          read_only   = 1'b0;
          dec_rdata   = llm_ctrl;
          wr_llm_ctrl = 1'b1;
        end
        ADDR_TX_CTRL: begin
          read_only  = 1'b0;
          dec_rdata  = tx_ctrl;
          wr_tx_ctrl = 1'b1;
        end
        ADDR_BLOCK_STATUS: dec_rdata = block_bits;
        ADDR_BLOCK_STICKY: begin
          read_only       = 1'b0;
          dec_rdata       = block_sticky;
          wr_block_sticky = 1'b1;
        end
        ADDR_BLOCK_MASK: begin
          read_only     = 1'b0;
          dec_rdata     = block_mask;
          wr_block_mask = 1'b1;
        end
        ADDR_LANE_MASK: begin
          read_only      = 1'b0;
          dec_rdata[5:0] = lane_mask;
          wr_lane_mask   = 1'b1;
        end
        ADDR_IRQ_SUMMARY:  dec_rdata = irq_summary;
        default:           mapped = 1'b0;
      endcase
    end

    dec_error       = !mapped || (req_write && (read_only || refused));
    writable        = decoding && req_write && !dec_error;

    wr_frame_ctrl   = wr_frame_ctrl && writable;
    wr_lane_ctrl    = wr_lane_ctrl && writable;
    wr_align_ctrl   = wr_align_ctrl && writable;
    wr_llm_ctrl     = wr_llm_ctrl && writable;
    wr_tx_ctrl      = wr_tx_ctrl && writable;
    wr_block_sticky = wr_block_sticky && writable;
    wr_block_mask   = wr_block_mask && writable;
    wr_lane_sticky  = wr_lane_sticky & {OTL_LANES{writable}};
    wr_lane_mask    = wr_lane_mask && writable;

    if (dec_error || req_write) begin
      dec_rdata = '0;
    end
  end

  // APB TRANSFER SEQUENCE
  // A counter read makes its RAM access in APB_COUNT_READ, which waits only
  // for the walk after reset, and takes the carry bit in the same cycle.
  assign count_issue = (apb_state == APB_COUNT_READ) && !reset_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state   <= APB_IDLE;
      req_write   <= 1'b0;
      req_addr    <= '0;
      req_wdata   <= '0;
      req_strb    <= '0;
      rsp_data    <= '0;
      rsp_error   <= 1'b0;
      count_row   <= '0;
      count_bank  <= 1'b0;
      count_carry <= '0;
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
          rsp_data  <= dec_rdata;
          rsp_error <= dec_error;
          count_row <= dec_count_row;
          if (dec_counter && !dec_error && !req_write) begin
            apb_state <= APB_COUNT_READ;
          end else begin
            apb_state <= APB_RESPOND;
          end
        end

        APB_COUNT_READ: begin
          if (count_issue) begin
            apb_state   <= APB_COUNT_DATA;
            count_bank  <= !acc_bank;
            count_carry <= carry[count_row];
          end
        end

        APB_COUNT_DATA: begin
          apb_state <= APB_RESPOND;
          rsp_data  <= data_t'(latched_value);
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

  a_count_read_bounded :
  assert property (apb_state == APB_COUNT_READ && !reset_walk |=> apb_state == APB_COUNT_DATA)
  else $error("counter read held outside the walk after reset");

  a_sticky_set_wins :
  assert property (wr_block_sticky |=> (block_sticky & $past(block_set)) == $past(block_set))
  else $error("sticky clear overrode a new set");

  a_irq_follows_summary :
  assert property (irq == $past(|irq_summary))
  else $error("irq does not follow the masked sticky bits");

  // Pending counts never full
  for (genvar row = 0; row < COUNTERS; row++) begin : g_pending_room
    a_pending_no_overflow :
    assert property (arrivals[row] |-> served[row] || pending[row] != PENDING_FULL)
    else $error("lane error pulse lost on a full pending count");
  end

  a_write_same_row :
  assert property (rmw_write |-> scan_row == $past(scan_row))
  else $error("counter write on another row than its read");

  a_latch_outside_walk :
  assert property (latch |-> !walk_active && !scan_start ##1 walk_active)
  else $error("latch during a walk or with a scanner read");

  a_walk_length :
  assert property (latch |=> walk_active && walk_row == '0)
  else $error("clear walk did not start at row 0");

  a_scanner_outside_walk :
  assert property (scan_start |-> !walk_active && !rmw_write)
  else $error("scanner access during a walk");

  a_write_follows_read :
  assert property (rmw_write |-> $past(scan_start))
  else $error("counter write without its read");

  a_scan_row_counter :
  assert property (scan_row <= LAST_COUNTER)
  else $error("scanner beyond the last counter");

  a_latched_bank_quiet :
  assert property (!reset_walk |-> !bank_we[!acc_bank])
  else $error("latched bank written outside the walk after reset");

  a_carry_stable :
  assert property (!$past(latch) |-> $stable(carry))
  else $error("carry bits changed outside a latch");

  a_count_issue_free :
  assert property (count_issue |-> !reset_walk)
  else $error("counter read during the walk after reset");

  a_period_nonzero :
  assert property (ctrl.frame_period != '0)
  else $error("frame period of zero");

  a_frame_write_nonzero :
  assert property (wr_frame_ctrl |-> !zero_period)
  else $error("FRAME_CTRL write of a zero period taken");

  logic zero_period_write;

  assign zero_period_write = decoding && req_write && zero_period
      && req_addr[15:2] == ADDR_FRAME_CTRL[15:2];

  a_zero_period_refused :
  assert property (zero_period_write |=> $stable(frame_ctrl) && apb_rsp.pslverr)
  else $error("FRAME_CTRL write of a zero period without PSLVERR");

  a_zero_period_no_data :
  assert property (zero_period_write |=> apb_rsp.pready && apb_rsp.prdata == '0)
  else $error("refused FRAME_CTRL write without PREADY or with data");
`endif

endmodule
