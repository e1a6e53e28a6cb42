// Testbench classes of the OTL4.4 block: APB master, scoreboards, environment and tests.

package bdo_otl_tb_pkg;

  import bdo_pkg::*;
  import bdo_otl_pkg::*;
  import bdo_otl_model_pkg::*;

  `include "bdo_otl_tb_regs.svh"
  `include "bdo_otl_apb_master.svh"
  `include "bdo_otl_rx_scoreboard.svh"
  `include "bdo_otl_env.svh"
  `include "bdo_otl_test_base.svh"
  `include "tests/otl_tests.svh"

endpackage
