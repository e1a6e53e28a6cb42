// TEST REGISTRY

`include "tests/rx_align_offsets.svh"
`include "tests/rx_ppm_fast.svh"
`include "tests/rx_hunt_fake_fas.svh"
`include "tests/rx_slip.svh"
`include "tests/rx_mfas_jump.svh"
`include "tests/rx_fas_corrupt.svh"
`include "tests/rx_lof.svh"
`include "tests/rx_lom.svh"
`include "tests/rx_bip.svh"
`include "tests/rx_bip_scope.svh"
`include "tests/rx_fec.svh"
`include "tests/rx_fec_boundary.svh"
`include "tests/rx_reset.svh"
`include "tests/reset_mid_traffic.svh"
`include "tests/rx_stopped_line.svh"
`include "tests/apb_ram_after_reset.svh"
`include "tests/trail_registry.svh"
`include "tests/chan_registry.svh"
`include "tests/tx_registry.svh"
`include "tests/review_registry.svh"
`include "tests/mut_registry.svh"
`include "tests/closure_registry.svh"

// A test name selects its class, and variants of one class differ by suffix
`define BDO_TEST(CLASS) begin CLASS test = new(name, vif, cfg); return test; end

function automatic bdo_test_base create_test(input string name, input virtual bdo_tb_if vif,
                                             input bdo_cfg_t cfg);
  case (name)
    "rx_align_offsets": `BDO_TEST(rx_align_offsets)
    "rx_ppm_fast_random", "rx_ppm_fast_clustered", "rx_ppm_fast_back_to_back",
    "rx_random_init_1", "rx_random_init_2", "rx_random_init_3": `BDO_TEST(rx_ppm_fast)
    "rx_hunt_fake_fas": `BDO_TEST(rx_hunt_fake_fas)
    "rx_slip_insert", "rx_slip_delete": `BDO_TEST(rx_slip)
    "rx_mfas_jump": `BDO_TEST(rx_mfas_jump)
    "rx_fas_corrupt_4", "rx_fas_corrupt_5": `BDO_TEST(rx_fas_corrupt)
    "rx_lof_default", "rx_lof_short": `BDO_TEST(rx_lof)
    "rx_lom_default", "rx_lom_short": `BDO_TEST(rx_lom)
    "rx_bip": `BDO_TEST(rx_bip)
    "rx_bip_scope": `BDO_TEST(rx_bip_scope)
    "rx_fec": `BDO_TEST(rx_fec)
    "rx_fec_boundary": `BDO_TEST(rx_fec_boundary)
    "rx_reset": `BDO_TEST(rx_reset)
    "reset_mid_traffic": `BDO_TEST(reset_mid_traffic)
    "rx_stopped_line": `BDO_TEST(rx_stopped_line)
    "apb_ram_after_reset": `BDO_TEST(apb_ram_after_reset)
    default: begin
      bdo_test_base test = create_trail_test(name, vif, cfg);
      if (test == null) test = create_chan_test(name, vif, cfg);
      if (test == null) test = create_tx_test(name, vif, cfg);
      if (test == null) test = create_review_test(name, vif, cfg);
      if (test == null) test = create_mut_test(name, vif, cfg);
      if (test == null) test = create_closure_test(name, vif, cfg);
      return test;
    end
  endcase
endfunction

`undef BDO_TEST
