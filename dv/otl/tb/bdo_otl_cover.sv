// Cover points of the OTL4.4 test plan, bound into bdo_otl_top.

`include "bdo_cover_macros.svh"

module bdo_otl_cover
  import bdo_pkg::*;
  import bdo_otl_pkg::*;
  import bdo_otl_tb_pkg::*;
#(
    parameter bdo_otl_cfg_t CFG = BDO_OTL_CFG_DEFAULT
) (
    input logic                              clk,
    input logic                              rst_n,
    input lane_status_t      [OTL_LANES-1:0] lane_status,
    input lane_errors_t      [OTL_LANES-1:0] lane_errors,
    input logic              [PHY_LANES-1:0] stop_tick,
    input logic                              duplicate,
    input otl_block_status_t                 block_status,
    input otl_tx_events_t                    tx_events,
    input otl_ctrl_t                         ctrl,
    input otu_word_t                         otu_rx,
    input otu_word_t                         otu_tx,
    input lane_tx_t                          lane_tx,
    input apb_req_t                          apb_req,
    input apb_rsp_t                          apb_rsp,
    input logic                              one_second,
    input logic                              irq
);

  localparam int unsigned WALK_CYCLES = 64;  // counter clear walk, after reset and each latch
  localparam int unsigned TRAFFIC_CYCLES = 16;
  localparam int unsigned ARRAY_LSB = 7;  // a per-position array spans 0x80 bytes
  localparam int unsigned POSITION_LSB = 2;
  localparam logic [31:0] COUNT_MAX = (32'd1 << CFG.error_count_bits) - 32'd1;

  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [$clog2(WALK_CYCLES+1)-1:0] walk_count_t;
  typedef logic [$clog2(TRAFFIC_CYCLES+1)-1:0] traffic_count_t;

  typedef struct packed {
    logic oof;
    logic lof;
    logic oor;
    logic lor;
    logic oollm;
    logic oomfas;
  } lane_alarms_t;

  localparam lane_alarms_t ALARMS_IN_RESET = '{oof: 1'b1, oor: 1'b1, default: 1'b0};

  // LANE ALARM EDGES OF ANY POSITION
  lane_alarms_t [OTL_LANES-1:0] alarms;
  lane_alarms_t [OTL_LANES-1:0] alarms_q;
  lane_alarms_t                 alarm_rise;
  lane_alarms_t                 alarm_fall;
  logic                         withdrawn_in_frame;
  logic                         any_oollm;

  always_comb begin
    for (int position = 0; position < OTL_LANES; position++) begin
      alarms[position] = '{
          oof: lane_status[position].oof,
          lof: lane_status[position].lof,
          oor: lane_status[position].oor,
          lor: lane_status[position].lor,
          oollm: lane_status[position].oollm,
          oomfas: lane_status[position].oomfas
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) alarms_q <= {OTL_LANES{ALARMS_IN_RESET}};
    else alarms_q <= alarms;
  end

  always_comb begin
    alarm_rise = '0;
    alarm_fall = '0;
    withdrawn_in_frame = 1'b0;
    any_oollm = 1'b0;
    for (int position = 0; position < OTL_LANES; position++) begin
      alarm_rise |= alarms[position] & ~alarms_q[position];
      alarm_fall |= alarms_q[position] & ~alarms[position];
      withdrawn_in_frame |= alarms[position].oor && !alarms_q[position].oor
          && !alarms[position].oof && !alarms_q[position].oof;
      any_oollm |= alarms[position].oollm;
    end
  end

  // STOPPED LANES
  logic stopped_in_frame;

  always_comb begin
    stopped_in_frame = 1'b0;
    for (int phy = 0; phy < PHY_LANES; phy++) begin
      for (int position = 0; position < PHY_POSITIONS; position++) begin
        stopped_in_frame |= stop_tick[phy] && !lane_status[PHY_POSITIONS*phy+position].oof;
      end
    end
  end

  // LOL CAUSES
  // LOL trails a duplicate by two cycles, so the timer case waits for two
  // cycles with neither a duplicate nor OOLLM behind it.
  logic [1:0] held_q;
  logic       lol_by_timer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else held_q <= {held_q[0], duplicate || any_oollm};
  end

  assign lol_by_timer = block_status.lol && !duplicate && !any_oollm && held_q == '0;

  // ERROR COUNTER LATCH
  // Latch cycles follow the register rules: the cycle after a strobe, or the
  // first cycle after a running clear walk.
  walk_count_t  walk_left_q;
  logic         strobe_q;
  logic         held_strobe_q;
  logic         latch_request;
  logic         latch;
  lane_errors_t error_kinds;

  assign latch_request = strobe_q || held_strobe_q;
  assign latch = latch_request && walk_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_left_q <= walk_count_t'(WALK_CYCLES);
      strobe_q <= 1'b0;
      held_strobe_q <= 1'b0;
    end else begin
      strobe_q <= one_second;
      held_strobe_q <= latch_request && !latch;
      if (latch) walk_left_q <= walk_count_t'(WALK_CYCLES);
      else if (walk_left_q != '0) walk_left_q <= walk_left_q - 1'b1;
    end
  end

  always_comb begin
    error_kinds = '0;
    for (int position = 0; position < OTL_LANES; position++) begin
      error_kinds |= lane_errors[position];
    end
  end

  // APB ERRORS
  typedef logic [APB_ADDR_W-1:ARRAY_LSB] region_t;

  localparam region_t LANE_STATUS_REGION = OTL_REG_LANE_STATUS[APB_ADDR_W-1:ARRAY_LSB];
  localparam region_t LANE_SKEW_REGION = OTL_REG_LANE_SKEW[APB_ADDR_W-1:ARRAY_LSB];
  localparam region_t LANE_STICKY_REGION = OTL_REG_LANE_STICKY[APB_ADDR_W-1:ARRAY_LSB];
  localparam region_t FAS_COUNT_REGION = OTL_REG_FAS_COUNT[APB_ADDR_W-1:ARRAY_LSB];
  localparam region_t LLM_COUNT_REGION = OTL_REG_LLM_COUNT[APB_ADDR_W-1:ARRAY_LSB];
  localparam region_t MFAS_COUNT_REGION = OTL_REG_MFAS_COUNT[APB_ADDR_W-1:ARRAY_LSB];

  logic     completing;
  logic     slave_error;
  address_t address;
  region_t  region;
  logic     counter_region;
  logic     position_region;
  logic     position_beyond;
  logic     read_only;
  logic     counter_read;

  assign completing = apb_req.psel && apb_req.penable && apb_rsp.pready;
  assign slave_error = completing && apb_rsp.pslverr;
  assign address = {apb_req.paddr[APB_ADDR_W-1:POSITION_LSB], POSITION_LSB'(0)};
  assign region = address[APB_ADDR_W-1:ARRAY_LSB];
  assign counter_region = region inside {FAS_COUNT_REGION, LLM_COUNT_REGION, MFAS_COUNT_REGION};
  assign position_region = counter_region
      || region inside {LANE_STATUS_REGION, LANE_SKEW_REGION, LANE_STICKY_REGION};
  assign position_beyond = position_region && int'(address[ARRAY_LSB-1:POSITION_LSB]) >= OTL_LANES;
  assign read_only = !position_beyond && (address inside {
      OTL_REG_ID, OTL_REG_BUILD, OTL_REG_BLOCK_STATUS, OTL_REG_IRQ_SUMMARY
  } || (position_region && region != LANE_STICKY_REGION));
  assign counter_read = completing && !apb_req.pwrite && !apb_rsp.pslverr && counter_region;

  // RESET IN TRAFFIC
  // traffic_q is not reset, because it must still show the cycle before a
  // reset when the reset arrives.
  traffic_count_t transmit_left_q;
  logic           traffic_q = 1'b0;
  logic           running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transmit_left_q <= '0;
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      if (lane_tx.valid) transmit_left_q <= traffic_count_t'(TRAFFIC_CYCLES);
      else if (transmit_left_q != '0) transmit_left_q <= transmit_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) traffic_q <= rst_n && block_status.aligned && transmit_left_q != '0;

  // LANE ALARMS
  `BDO_COVER(c_oof_declared, alarm_rise.oof)
  `BDO_COVER(c_oof_cleared, alarm_fall.oof)
  `BDO_COVER(c_lof_declared, alarm_rise.lof)
  `BDO_COVER(c_lof_cleared, alarm_fall.lof)
  `BDO_COVER(c_oor_declared, alarm_rise.oor)
  `BDO_COVER(c_oor_cleared, alarm_fall.oor)
  `BDO_COVER(c_lor_declared, alarm_rise.lor)
  `BDO_COVER(c_lor_cleared, alarm_fall.lor)
  `BDO_COVER(c_oollm_declared, alarm_rise.oollm)
  `BDO_COVER(c_oollm_cleared, alarm_fall.oollm)
  `BDO_COVER(c_oomfas_declared, alarm_rise.oomfas)
  `BDO_COVER(c_oomfas_cleared, alarm_fall.oomfas)
  `BDO_COVER(c_number_withdrawn_in_frame, withdrawn_in_frame)

  // LANE ERRORS AND STOPPED LANES
  `BDO_COVER(c_fas_error, error_kinds.fas)
  `BDO_COVER(c_llm_error, error_kinds.llm)
  `BDO_COVER(c_mfas_error, error_kinds.mfas)
  `BDO_COVER(c_stopped_period, stop_tick != '0)
  `BDO_COVER(c_stopped_period_in_frame, stopped_in_frame)

  // BLOCK ALARMS
  `BDO_COVER(c_duplicate, $rose(duplicate))
  `BDO_COVER_EDGES(ool, block_status.ool)
  `BDO_COVER_EDGES(lol, block_status.lol)
  `BDO_COVER_EDGES(high_skew, block_status.high_skew)
  `BDO_COVER(c_lol_by_duplicate, block_status.lol && duplicate)
  `BDO_COVER(c_lol_by_oollm, block_status.lol && any_oollm && !duplicate)
  `BDO_COVER(c_lol_by_timer, lol_by_timer)

  // LLM OPTIONS
  `BDO_COVER(c_llm_restore_off, otu_rx.valid && otu_rx.sof && !ctrl.llm_restore)
  `BDO_COVER(c_llm_insert_off, otu_tx.valid && otu_tx.sof && !ctrl.llm_insert)

  // TRANSMIT INTERFACE ERRORS
  `BDO_COVER(c_tx_missing, tx_events.missing)
  `BDO_COVER(c_tx_unexpected, tx_events.unexpected)
  `BDO_COVER(c_tx_sof_error, tx_events.sof_error)

  // ERROR COUNTERS
  `BDO_COVER(c_counters_latched, latch)
  `BDO_COVER(c_strobe_held_by_walk, strobe_q && walk_left_q != '0)
  `BDO_COVER(c_error_in_latch_cycle, latch && error_kinds != '0)
  `BDO_COVER(c_counter_read_saturated, counter_read && apb_rsp.prdata == COUNT_MAX)

  // PSLVERR KINDS
  `BDO_COVER(c_pslverr_unmapped_read, slave_error && !apb_req.pwrite && !position_beyond)
  `BDO_COVER(c_pslverr_unmapped_write,
                 slave_error && apb_req.pwrite && !position_beyond && !read_only)
  `BDO_COVER(c_pslverr_position_beyond, slave_error && position_beyond)
  `BDO_COVER(c_pslverr_read_only_write, slave_error && apb_req.pwrite && read_only)

  // INTERRUPT
  `BDO_COVER_EDGES(irq, irq)

  // RESET
  // Reset itself disables the other points, so this one has no disable clause.
  c_reset_in_traffic :
  cover property (@(posedge clk) !rst_n && traffic_q);
  `BDO_COVER(c_access_in_cycle_0, !running_q && apb_req.psel && apb_req.penable)

endmodule

bind bdo_otl_top bdo_otl_cover #(
    .CFG(CFG)
) u_otl_cover (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .lane_status (lane_status),
    .lane_errors (lane_errors),
    .stop_tick   (stop_tick),
    .duplicate   (duplicate),
    .block_status(block_status),
    .tx_events   (tx_events),
    .ctrl        (ctrl),
    .otu_rx      (otu_rx),
    .otu_tx      (otu_tx),
    .lane_tx     (lane_tx),
    .apb_req     (apb_req),
    .apb_rsp     (apb_rsp),
    .one_second  (one_second),
    .irq         (irq)
);

`undef BDO_COVER
`undef BDO_COVER_EDGES
