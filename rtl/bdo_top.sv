// OTU4 framer and ODU4 overhead processor, both directions, 320-bit words.

// Build selection for lint and synthesis, for example +define+BDO_BUILD=BDO_CFG_SMPM
`ifndef BDO_BUILD
`define BDO_BUILD BDO_CFG_DEFAULT
`endif

module bdo_top
  import bdo_pkg::*;
#(
  parameter bdo_cfg_t CFG = `BDO_BUILD,
  parameter type line_rx_t = bdo_pkg::line_rx_t,
  parameter type fec_sideband_t = bdo_pkg::fec_sideband_t,
  parameter type client_rx_t = bdo_pkg::client_rx_t,
  parameter type client_tx_req_t = bdo_pkg::client_tx_req_t,
  parameter type client_tx_rsp_t = bdo_pkg::client_tx_rsp_t,
  parameter type line_tx_t = bdo_pkg::line_tx_t,
  parameter type gcc_byte_t = bdo_pkg::gcc_byte_t,
  parameter type apb_req_t = bdo_pkg::apb_req_t,
  parameter type apb_rsp_t = bdo_pkg::apb_rsp_t
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  line_rx_t                           line_rx,
  input  fec_sideband_t                      fec_sideband,
  output client_rx_t                         client_rx,
  output client_tx_req_t                     client_tx_req,
  input  client_tx_rsp_t                     client_tx_rsp,
  input  logic                               line_tx_slot,
  output line_tx_t                           line_tx,
  output gcc_byte_t      [GCC_CHANNELS-1:0]  gcc_rx,
  input  logic           [GCC_CHANNELS-1:0]  gcc_rx_ready,
  input  gcc_byte_t      [GCC_CHANNELS-1:0]  gcc_tx,
  output logic           [GCC_CHANNELS-1:0]  gcc_tx_ready,
  input  apb_req_t                           apb_req,
  output apb_rsp_t                           apb_rsp,
  input  logic                               one_second,
  output logic                               irq
);

  // RESET
  logic core_rst_n;
  logic core_run;  // released reset for data paths

  bdo_reset_sync u_reset_sync (
    .clk     (clk),
    .rst_n   (rst_n),
    .rst_n_o (core_rst_n),
    .run_o   (core_run)
  );

  // INTERNAL NETS
  bdo_ctrl_t                         ctrl;
  bdo_status_t                       status;
  bdo_events_t                       events;
  rx_word_t                          rx_word;
  rx_align_t                         align;
  oh_row_t                           oh_row;
  slot_t                             slot;
  logic           [31:0]             fec_corrected;
  logic           [31:0]             fec_uncorrectable;
  logic                              counters_latched;
  trail_defects_t [MAX_TRAILS-1:0]   raw_defects;
  trail_defects_t [MAX_TRAILS-1:0]   correlated_defects;
  bwd_report_t                       bwd_report;
  bwd_info_t      [MAX_TRAILS-1:0]   bwd_info;
  logic           [MAX_TRAILS-1:0]   bwd_take;
  client_action_t                    client_action;
  chan_status_t                      chan_status;
  chan_events_t                      chan_events;
  gcc_pair_t      [GCC_CHANNELS-1:0] gcc_tx_head;
  logic           [GCC_CHANNELS-1:0] gcc_tx_pop;
  tx_events_t                        tx_events;
  logic           [3:0]              tx_latency;
  ram_req_t                          trail_ram_req;
  ram_rsp_t                          trail_ram_rsp;
  ram_req_t                          chan_ram_req;
  ram_rsp_t                          chan_ram_rsp;
  ram_req_t                          tx_ram_req;
  ram_rsp_t                          tx_ram_rsp;
  logic                              ram_ready;
  cnt_rd_req_t                       cnt_rd_req;
  cnt_rd_rsp_t                       cnt_rd_rsp;
  trail_reg_req_t                    trail_reg_req;
  trail_reg_rsp_t                    trail_reg_rsp;
  logic           [MAX_TRAILS-1:0]   trail_irq;

  // RECEIVE PATH
  bdo_line_rx #(
    .line_rx_t (line_rx_t)
  ) u_line_rx (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .line_rx    (line_rx),
    .lof_frames (ctrl.persist.lof_frames),
    .lom_frames (ctrl.persist.lom_frames),
    .rx_word    (rx_word),
    .align      (align)
  );

  bdo_oh_extract #(
    .CFG            (CFG),
    .fec_sideband_t (fec_sideband_t)
  ) u_oh_extract (
    .clk               (clk),
    .rst_n             (core_rst_n),
    .rx_word           (rx_word),
    .align             (align),
    .fec_sideband      (fec_sideband),
    .one_second        (one_second),
    .oh_row            (oh_row),
    .slot              (slot),
    .fec_corrected     (fec_corrected),
    .fec_uncorrectable (fec_uncorrectable),
    .counters_latched  (counters_latched)
  );

  bdo_trail_engine #(
    .CFG (CFG)
  ) u_trail_engine (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .run        (core_run),
    .slot       (slot),
    .oh_row     (oh_row),
    .trail_cfg  (ctrl.trail),
    .persist    (ctrl.persist),
    .ram_ready  (ram_ready),
    .ram_req    (trail_ram_req),
    .ram_rsp    (trail_ram_rsp),
    .cnt_rd_req (cnt_rd_req),
    .cnt_rd_rsp (cnt_rd_rsp),
    .reg_req    (trail_reg_req),
    .reg_rsp    (trail_reg_rsp),
    .irq_summary(trail_irq),
    .defects    (raw_defects),
    .bwd_report (bwd_report)
  );

  bdo_oh_channels #(
    .CFG        (CFG),
    .gcc_byte_t (gcc_byte_t)
  ) u_oh_channels (
    .clk          (clk),
    .rst_n        (core_rst_n),
    .slot         (slot),
    .oh_row       (oh_row),
    .chan_cfg     (ctrl.chan),
    .persist      (ctrl.persist),
    .ram_ready    (ram_ready),
    .ram_req      (chan_ram_req),
    .ram_rsp      (chan_ram_rsp),
    .gcc_rx       (gcc_rx),
    .gcc_rx_ready (gcc_rx_ready),
    .gcc_tx       (gcc_tx),
    .gcc_tx_ready (gcc_tx_ready),
    .gcc_tx_head  (gcc_tx_head),
    .gcc_tx_pop   (gcc_tx_pop),
    .status       (chan_status),
    .events       (chan_events)
  );

  bdo_consequent #(
    .CFG (CFG)
  ) u_consequent (
    .clk        (clk),
    .rst_n      (core_rst_n),
    .align      (align),
    .trail_cfg  (ctrl.trail),
    .raw        (raw_defects),
    .plm        (chan_status.plm),
    .bwd_report (bwd_report),
    .bwd_take   (bwd_take),
    .correlated (correlated_defects),
    .action     (client_action),
    .bwd_info   (bwd_info)
  );

  bdo_rx_client #(
    .client_rx_t (client_rx_t)
  ) u_rx_client (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .rx_word   (rx_word),
    .action    (client_action),
    .client_rx (client_rx)
  );

  // TRANSMIT PATH
  bdo_tx #(
    .CFG             (CFG),
    .client_tx_req_t (client_tx_req_t),
    .client_tx_rsp_t (client_tx_rsp_t),
    .line_tx_t       (line_tx_t)
  ) u_tx (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .run           (core_run),
    .line_tx_slot  (line_tx_slot),
    .client_tx_req (client_tx_req),
    .client_tx_rsp (client_tx_rsp),
    .line_tx       (line_tx),
    .tx_cfg        (ctrl.tx),
    .trail_cfg     (ctrl.trail),
    .chan_cfg      (ctrl.chan),
    .ram_ready     (ram_ready),
    .ram_req       (tx_ram_req),
    .ram_rsp       (tx_ram_rsp),
    .bwd_info      (bwd_info),
    .bwd_take      (bwd_take),
    .gcc_tx_head   (gcc_tx_head),
    .gcc_tx_pop    (gcc_tx_pop),
    .events        (tx_events),
    .latency       (tx_latency)
  );

  // REGISTERS AND SHARED RAM
  always_comb begin
    status.align             = align;
    status.raw               = raw_defects;
    status.correlated        = correlated_defects;
    status.action            = client_action;
    status.chan              = chan_status;
    status.fec_corrected     = fec_corrected;
    status.fec_uncorrectable = fec_uncorrectable;
    status.tx_latency        = tx_latency;
    events.chan              = chan_events;
    events.tx                = tx_events;
    events.counters_latched  = counters_latched;
  end

  bdo_regs #(
    .CFG       (CFG),
    .apb_req_t (apb_req_t),
    .apb_rsp_t (apb_rsp_t)
  ) u_regs (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .apb_req       (apb_req),
    .apb_rsp       (apb_rsp),
    .ctrl          (ctrl),
    .status        (status),
    .events        (events),
    .trail_ram_req (trail_ram_req),
    .trail_ram_rsp (trail_ram_rsp),
    .chan_ram_req  (chan_ram_req),
    .chan_ram_rsp  (chan_ram_rsp),
    .tx_ram_req    (tx_ram_req),
    .tx_ram_rsp    (tx_ram_rsp),
    .ram_ready     (ram_ready),
    .cnt_rd_req    (cnt_rd_req),
    .cnt_rd_rsp    (cnt_rd_rsp),
    .trail_reg_req (trail_reg_req),
    .trail_reg_rsp (trail_reg_rsp),
    .trail_irq     (trail_irq),
    .irq           (irq)
  );

endmodule
