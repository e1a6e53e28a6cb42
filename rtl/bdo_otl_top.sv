// OTL4.4 multilane receiver and transmitter for one OTU4.

module bdo_otl_top
  import bdo_otl_pkg::*;
#(
    parameter bdo_otl_cfg_t CFG = BDO_OTL_CFG_DEFAULT,
    parameter type lane_rx_t = bdo_otl_pkg::lane_rx_t,
    parameter type lane_tx_t = bdo_otl_pkg::lane_tx_t,
    parameter type otu_rx_t = bdo_otl_pkg::otu_word_t,
    parameter type otu_tx_t = bdo_otl_pkg::otu_word_t,
    parameter type apb_req_t = bdo_pkg::apb_req_t,
    parameter type apb_rsp_t = bdo_pkg::apb_rsp_t
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  lane_rx_t [PHY_LANES-1:0] lane_rx,
    output otu_rx_t                  otu_rx,
    input  logic                     lane_tx_slot,
    output lane_tx_t                 lane_tx,
    output logic                     otu_tx_slot,
    input  otu_tx_t                  otu_tx,
    input  apb_req_t                 apb_req,
    output apb_rsp_t                 apb_rsp,
    input  logic                     one_second,
    output logic                     irq
);

  // RESET
  logic core_rst_n;
  logic core_run;  // released reset for data paths

  bdo_reset_sync u_reset_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_n_o(core_rst_n),
      .run_o  (core_run)
  );

  // INTERNAL NETS
  otl_ctrl_t                          ctrl;
  logic                               period_tick;
  logic              [ PHY_LANES-1:0] stop_tick;
  lane_word_t        [ OTL_LANES-1:0] position_word;
  lane_status_t      [ OTL_LANES-1:0] lane_status;
  lane_errors_t      [ OTL_LANES-1:0] lane_errors;
  lane_chunk_t       [ OTL_LANES-1:0] chunk;
  logic              [ OTL_LANES-1:0] chunk_taken;
  logic                               map_valid;
  logic                               duplicate;
  skew_t             [ OTL_LANES-1:0] skew;
  otl_block_status_t                  block_status;
  otl_tx_events_t                     tx_events;

  // RECEIVE LANES
  bdo_otl_rx_timer #(
      .lane_rx_t(lane_rx_t)
  ) u_rx_timer (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .lane_rx     (lane_rx),
      .frame_period(ctrl.frame_period),
      .period_tick (period_tick),
      .stop_tick   (stop_tick)
  );

  for (genvar phy = 0; phy < PHY_LANES; phy++) begin : g_phy
    for (genvar position = 0; position < PHY_POSITIONS; position++) begin : g_position
      bdo_otl_rx_lane #(
          .POSITION (position),
          .lane_rx_t(lane_rx_t)
      ) u_rx_lane (
          .clk        (clk),
          .rst_n      (core_rst_n),
          .lane_rx    (lane_rx[phy]),
          .period_tick(period_tick),
          .stop_tick  (stop_tick[phy]),
          .lof_periods(ctrl.lof_periods),
          .lor_periods(ctrl.lor_periods),
          .word       (position_word[PHY_POSITIONS*phy+position]),
          .status     (lane_status[PHY_POSITIONS*phy+position]),
          .errors     (lane_errors[PHY_POSITIONS*phy+position])
      );
    end
  end

  // REORDER AND DESKEW
  bdo_otl_rx_reorder u_rx_reorder (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .position_word(position_word),
      .lane_status  (lane_status),
      .chunk_taken  (chunk_taken),
      .chunk        (chunk),
      .map_valid    (map_valid),
      .duplicate    (duplicate)
  );

  bdo_otl_rx_deskew #(
      .otu_rx_t(otu_rx_t)
  ) u_rx_deskew (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .chunk          (chunk),
      .chunk_taken    (chunk_taken),
      .map_valid      (map_valid),
      .duplicate      (duplicate),
      .lane_status    (lane_status),
      .period_tick    (period_tick),
      .lol_periods    (ctrl.lol_periods),
      .high_skew_words(ctrl.high_skew_words),
      .llm_restore    (ctrl.llm_restore),
      .otu_rx         (otu_rx),
      .block_status   (block_status),
      .skew           (skew)
  );

  // TRANSMIT
  bdo_otl_tx #(
      .lane_tx_t(lane_tx_t),
      .otu_tx_t (otu_tx_t)
  ) u_tx (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .run         (core_run),
      .lane_tx_slot(lane_tx_slot),
      .otu_tx_slot (otu_tx_slot),
      .otu_tx      (otu_tx),
      .lane_tx     (lane_tx),
      .tx_latency  (ctrl.tx_latency),
      .llm_insert  (ctrl.llm_insert),
      .events      (tx_events)
  );

  // REGISTERS
  bdo_otl_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .apb_req     (apb_req),
      .apb_rsp     (apb_rsp),
      .ctrl        (ctrl),
      .lane_status (lane_status),
      .lane_errors (lane_errors),
      .skew        (skew),
      .block_status(block_status),
      .tx_events   (tx_events),
      .one_second  (one_second),
      .irq         (irq)
  );

endmodule
