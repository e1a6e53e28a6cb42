// TEST DISPATCHER
//
// Alarm, counter, register and reset tests are created by the alarm registry
// (tests/alarm_registry.svh), which must define
//
//   function automatic bdo_otl_test_base create_alarm_test(
//       input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
//
// returning null for a name it does not own. Its test classes extend
// bdo_otl_test_base with the constructor new(name, vif, cfg). The registry
// includes its own model and test files.

`include "tests/rx_base.svh"
`include "tests/rx_skew_sweep.svh"
`include "tests/rx_skew_capacity.svh"
`include "tests/rx_ppm_gaps.svh"
`include "tests/rx_llm_restore.svh"
`include "tests/rx_impairments.svh"
`include "tests/tx_striping.svh"
`include "tests/tx_latency_take.svh"
`include "tests/tx_interface_errors.svh"
`include "tests/tx_loopback.svh"
`include "tests/alarm_registry.svh"
`include "tests/mut_otl_tests.svh"
`include "tests/alarm_counter_saturation.svh"

// A test name selects its class, and variants of one class differ by suffix
`define BDO_OTL_TEST(CLASS) begin CLASS test = new(name, vif, cfg); return test; end

function automatic bdo_otl_test_base create_test(input string name,
                                                 input virtual bdo_otl_tb_if vif,
                                                 input bdo_otl_cfg_t cfg);
  case (name)
    "rx_smoke": `BDO_OTL_TEST(bdo_otl_test_base)
    "rx_skew_sweep": `BDO_OTL_TEST(rx_skew_sweep)
    "rx_skew_inside", "rx_skew_beyond", "rx_skew_step_inside", "rx_skew_step_beyond":
    `BDO_OTL_TEST(rx_skew_capacity)
    "rx_ppm_random", "rx_ppm_clustered", "rx_ppm_back_to_back", "rx_ppm_even", "rx_ppm_drain",
    "rx_ppm_mixed", "rx_llm_wrap":
    `BDO_OTL_TEST(rx_ppm_gaps)
    "rx_llm_restore_on", "rx_llm_restore_off": `BDO_OTL_TEST(rx_llm_restore)
    "rx_slip", "rx_lane_hold", "rx_lane_hold_short", "rx_duplicate_lane", "rx_llm_insert_off":
    `BDO_OTL_TEST(rx_impairments)
    "tx_striping", "tx_striping_latency_0", "tx_striping_latency_63", "tx_striping_no_insert",
    "tx_striping_bursts", "tx_striping_ppm", "tx_striping_llm_wrap":
    `BDO_OTL_TEST(tx_striping)
    "tx_latency_sweep": `BDO_OTL_TEST(tx_latency_sweep)
    "tx_latency_traffic": `BDO_OTL_TEST(tx_latency_traffic)
    "tx_latency_up", "tx_latency_down", "tx_latency_down_gaps", "tx_latency_down_stray",
        "tx_latency_down_stopped", "tx_latency_after_sof":
    `BDO_OTL_TEST(tx_latency_take)
    "tx_missing_word", "tx_unexpected_word", "tx_sof_early", "tx_sof_late", "tx_sof_row_early",
    "tx_sof_row_late":
    `BDO_OTL_TEST(tx_interface_errors)
    "tx_loopback", "tx_loopback_no_restore": `BDO_OTL_TEST(tx_loopback)
    "mut_counter_carry": `BDO_OTL_TEST(mut_counter_carry)
    "alarm_counter_saturation": `BDO_OTL_TEST(alarm_counter_saturation)
    default: return create_alarm_test(name, vif, cfg);
  endcase
endfunction

`undef BDO_OTL_TEST
