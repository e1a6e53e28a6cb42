// Port bundle and design probes shared by the testbench classes.

interface bdo_tb_if
  import bdo_pkg::*;
();

  logic                              clk;
  logic                              rst_n;

  // DUT PORTS
  line_rx_t                          line_rx;
  fec_sideband_t                     fec_sideband;
  client_rx_t                        client_rx;
  client_tx_req_t                    client_tx_req;
  client_tx_rsp_t                    client_tx_rsp;
  logic                              line_tx_slot;
  line_tx_t                          line_tx;
  gcc_byte_t      [GCC_CHANNELS-1:0] gcc_rx;
  logic           [GCC_CHANNELS-1:0] gcc_rx_ready;
  gcc_byte_t      [GCC_CHANNELS-1:0] gcc_tx;
  logic           [GCC_CHANNELS-1:0] gcc_tx_ready;
  apb_req_t                          apb_req;
  apb_rsp_t                          apb_rsp;
  logic                              one_second;
  logic                              irq;

  // TOP-LEVEL PROBES
  rx_align_t                         align;
  bdo_status_t                       status;
  slot_t                             slot;
  logic                              counters_latched;
  trail_reg_req_t                    trail_reg_req;
  trail_reg_rsp_t                    trail_reg_rsp;

  // Client latency of a slot in this cycle, and the words that latency
  // changes have dropped, for the line_tx latency check
  logic           [             3:0] client_latency;
  int unsigned                       tx_dropped;

  // FEC accumulator deposit, see tb_top
  logic                              fec_deposit;
  logic           [            31:0] fec_deposit_value;

endinterface
