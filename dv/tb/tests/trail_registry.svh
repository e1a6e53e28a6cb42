// TRAIL TEST REGISTRY

`include "../model/bdo_trail_model.svh"
`include "tests/trail_base.svh"
`include "tests/trail_bip.svh"
`include "tests/trail_biae.svh"
`include "tests/trail_stat_alt.svh"
`include "tests/trail_tti_change.svh"
`include "tests/trail_tim.svh"
`include "tests/trail_tti_yyyxy.svh"
`include "tests/trail_latch.svh"
`include "tests/trail_expected_rewrite.svh"
`include "tests/trail_modes.svh"
`include "tests/trail_saturation.svh"
`include "tests/trail_random.svh"
`include "tests/trail_state_in_slot.svh"
`include "tests/trail_read_in_latch.svh"

function automatic bdo_test_base create_trail_test(input string name, input virtual bdo_tb_if vif,
                                                 input bdo_cfg_t cfg);
  trail_bip              bip;
  trail_biae             biae;
  trail_stat_alt         stat_alt;
  trail_tti_change       tti_change;
  trail_tim              tim;
  trail_tti_yyyxy        yyyxy;
  trail_latch_sweep      latch_sweep;
  trail_latch_stopped    latch_stopped;
  trail_expected_rewrite expected_rewrite;
  trail_modes            modes;
  trail_saturation       saturation;
  trail_random           random;
  trail_state_in_slot    state_in_slot;
  trail_read_in_latch    read_in_latch;
  case (name)
    "trail_bip": begin bip = new(name, vif, cfg); return bip; end
    "trail_biae": begin biae = new(name, vif, cfg); return biae; end
    "trail_stat_alt": begin stat_alt = new(name, vif, cfg); return stat_alt; end
    "trail_tti_change": begin tti_change = new(name, vif, cfg); return tti_change; end
    "trail_tim_single_error": begin tim = new(name, vif, cfg, 0); return tim; end
    "trail_tim_slip": begin tim = new(name, vif, cfg, 1); return tim; end
    "trail_tti_yyyxy": begin yyyxy = new(name, vif, cfg); return yyyxy; end
    "trail_latch_sweep": begin latch_sweep = new(name, vif, cfg); return latch_sweep; end
    "trail_latch_stopped": begin latch_stopped = new(name, vif, cfg); return latch_stopped; end
    "trail_expected_rewrite": begin expected_rewrite = new(name, vif, cfg); return expected_rewrite; end
    "trail_modes": begin modes = new(name, vif, cfg); return modes; end
    "trail_saturation": begin saturation = new(name, vif, cfg); return saturation; end
    "trail_random", "trail_random_1", "trail_random_2", "trail_random_3": begin
      random = new(name, vif, cfg);
      return random;
    end
    "trail_state_in_slot": begin
      state_in_slot = new(name, vif, cfg);
      return state_in_slot;
    end
    "trail_read_in_latch": begin
      read_in_latch = new(name, vif, cfg);
      return read_in_latch;
    end
    default: return null;
  endcase
endfunction
