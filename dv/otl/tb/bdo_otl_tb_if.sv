// Port bundle and design probes of the OTL4.4 testbench.

interface bdo_otl_tb_if
  import bdo_pkg::*;
  import bdo_otl_pkg::*;
();

  logic                                  clk;
  logic                                  rst_n;

  // DUT PORTS
  lane_rx_t          [PHY_LANES-1:0]     lane_rx;
  otu_word_t                             otu_rx;
  logic                                  lane_tx_slot;
  lane_tx_t                              lane_tx;
  logic                                  otu_tx_slot;
  otu_word_t                             otu_tx;
  apb_req_t                              apb_req;
  apb_rsp_t                              apb_rsp;
  logic                                  one_second;
  logic                                  irq;

  // TOP-LEVEL PROBES
  otl_ctrl_t                             ctrl;
  logic                                  period_tick;
  logic              [PHY_LANES-1:0]     stop_tick;
  lane_status_t      [OTL_LANES-1:0]     lane_status;
  lane_errors_t      [OTL_LANES-1:0]     lane_errors;
  logic                                  map_valid;
  logic                                  duplicate;
  skew_t             [OTL_LANES-1:0]     skew;
  otl_block_status_t                     block_status;
  otl_tx_events_t                        tx_events;

endinterface
