// ALARM TEST REGISTRY

import bdo_otl_pkg::*;

`include "bdo_otl_alarm_model.svh"
`include "tests/alarm_base.svh"
`include "tests/alarm_lane.svh"
`include "tests/alarm_flywheel.svh"
`include "tests/alarm_stop.svh"
`include "tests/alarm_counter_latch.svh"
`include "tests/alarm_high_skew.svh"
`include "tests/alarm_regs.svh"
`include "tests/alarm_irq.svh"
`include "tests/alarm_reset.svh"
`include "tests/alarm_skew_ticks.svh"
`include "tests/alarm_frame_ctrl.svh"
`include "tests/alarm_counter_burst.svh"

`define BDO_ALARM_TEST(CLASS) begin CLASS test = new(name, vif, cfg); return test; end

function automatic bdo_otl_test_base create_alarm_test(
    input string name, input virtual bdo_otl_tb_if vif, input bdo_otl_cfg_t cfg);
  case (name)
    "alarm_fas", "alarm_llm", "alarm_mfas": `BDO_ALARM_TEST(alarm_lane_errors)
    "alarm_llm_off": `BDO_ALARM_TEST(alarm_llm_off)
    "alarm_duplicate": `BDO_ALARM_TEST(alarm_duplicate)
    "alarm_stuck": `BDO_ALARM_TEST(alarm_stuck)
    "alarm_flywheel_lost_one", "alarm_flywheel_lost_two", "alarm_flywheel_wrong_accept",
    "alarm_flywheel_isolated":
    `BDO_ALARM_TEST(alarm_flywheel)
    "alarm_slip_delete", "alarm_slip_insert": `BDO_ALARM_TEST(alarm_slip)
    "alarm_stop", "alarm_stop_default": `BDO_ALARM_TEST(alarm_stop)
    "alarm_latch_stop": `BDO_ALARM_TEST(alarm_latch_stop)
    "alarm_counter_latch", "alarm_counter_latch_walk": `BDO_ALARM_TEST(alarm_counter_latch)
    "alarm_counter_latch_saturation": `BDO_ALARM_TEST(alarm_counter_latch_saturation)
    "alarm_lol_default": `BDO_ALARM_TEST(alarm_lol_default)
    "alarm_high_skew", "alarm_high_skew_small": `BDO_ALARM_TEST(alarm_high_skew)
    "alarm_regs": `BDO_ALARM_TEST(alarm_regs)
    "alarm_irq": `BDO_ALARM_TEST(alarm_irq)
    "alarm_reset": `BDO_ALARM_TEST(alarm_reset)
    "alarm_skew_ticks", "alarm_skew_ticks_low": `BDO_ALARM_TEST(alarm_skew_ticks)
    "alarm_frame_ctrl": `BDO_ALARM_TEST(alarm_frame_ctrl)
    "alarm_counter_burst_resume", "alarm_counter_burst_period", "alarm_counter_burst_all",
    "alarm_counter_burst_max":
    `BDO_ALARM_TEST(alarm_counter_burst)
    default: return null;
  endcase
endfunction

`undef BDO_ALARM_TEST
