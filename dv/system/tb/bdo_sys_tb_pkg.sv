// Testbench classes of the system chain: framer, FEC models, OTL4.4 block and lane skew model.

package bdo_sys_tb_pkg;

  import bdo_pkg::*;
  import bdo_otl_pkg::*;
  import bdo_otl_model_pkg::*;

  // CHAIN TIMING
  localparam int unsigned FEC_TX_DELAY = 6;  // framer line_tx to OTL otu_tx
  localparam int unsigned FEC_RX_DELAY = 5;  // OTL otu_rx to framer line_rx
  localparam int unsigned FRAMER_TX_DEPTH = 3;  // D of the framer transmit pipeline
  localparam int unsigned OTL_TX_DEPTH = 3;  // lane_tx after its slot, beyond TX_LATENCY
  localparam int unsigned LANE_FRAME_CYCLES = LANE_FRAME_FRAMES * FRAME_PERIOD_DEFAULT;

  `include "bdo_tb_regs.svh"
  `include "bdo_apb_master.svh"
  `include "bdo_otl_tb_regs.svh"
  `include "bdo_otl_apb_master.svh"

  // Framer registers that the shared register list leaves out
  localparam reg_addr_t FRAMER_REG_PT_STATUS = 16'h0308;
  localparam reg_addr_t FRAMER_REG_TX_STATUS = 16'h0310;
  localparam reg_addr_t FRAMER_REG_DEFECT_STATUS = 16'h0400;  // + 4t
  localparam reg_addr_t FRAMER_REG_ALIGN_STICKY = 16'h0500;
  localparam reg_addr_t FRAMER_REG_ACTION_STICKY = 16'h0504;
  localparam reg_addr_t FRAMER_REG_CHAN_STICKY = 16'h0508;

  // A client frame is checked when the framer has been clean this long before its word 0
  localparam longint CLIENT_GUARD_CYCLES = 64;

  `include "bdo_sys_payload.svh"
  `include "bdo_sys_recorder.svh"
  `include "bdo_sys_env.svh"
  `include "bdo_sys_test_base.svh"
  `include "tests/system_tests.svh"

endpackage
