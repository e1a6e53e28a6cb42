// TX TEST REGISTRY

`include "../model/bdo_tx_model.svh"
`include "../model/bdo_bwd_model.svh"
`include "tests/tx_mapper.svh"
`include "tests/tx_base.svh"
`include "tests/tx_overhead.svh"
`include "tests/tx_latency.svh"
`include "tests/tx_latency_change.svh"
`include "tests/tx_loopback.svh"
`include "tests/tx_r1_psi.svh"
`include "tests/tx_bei.svh"
`include "tests/tx_maint.svh"
`include "tests/tx_fec_modes.svh"
`include "tests/tx_missing_rsp.svh"
`include "tests/tx_reset.svh"
`include "tests/tx_apb_map.svh"
`include "tests/tx_bdi_biae.svh"
`include "tests/tx_biae_take.svh"

function automatic bdo_test_base create_tx_test(input string name, input virtual bdo_tb_if vif,
                                                input bdo_cfg_t cfg);
  tx_overhead overhead;
  tx_latency latency;
  tx_latency_change latency_change;
  tx_loopback loopback;
  tx_r1_psi r1;
  tx_bei bei;
  tx_maint maint;
  tx_fec_modes fec_modes;
  tx_missing_rsp missing_rsp;
  tx_reset reset;
  tx_apb_map apb_map;
  tx_bdi_biae bdi_biae;
  tx_biae_take biae_take;
  case (name)
    "tx_overhead", "tx_overhead_modes": begin
      overhead = new(name, vif, cfg);
      return overhead;
    end
    "tx_latency", "tx_latency_0", "tx_latency_4", "tx_latency_9", "tx_latency_15": begin
      latency = new(name, vif, cfg);
      return latency;
    end
    "tx_latency_change": begin
      latency_change = new(name, vif, cfg);
      return latency_change;
    end
    "tx_loopback": begin
      loopback = new(name, vif, cfg);
      return loopback;
    end
    "tx_r1_psi": begin
      r1 = new(name, vif, cfg);
      return r1;
    end
    "tx_bei": begin
      bei = new(name, vif, cfg);
      return bei;
    end
    "tx_maint": begin
      maint = new(name, vif, cfg);
      return maint;
    end
    "tx_fec_modes": begin
      fec_modes = new(name, vif, cfg);
      return fec_modes;
    end
    "tx_missing_rsp": begin
      missing_rsp = new(name, vif, cfg);
      return missing_rsp;
    end
    "tx_reset": begin
      reset = new(name, vif, cfg);
      return reset;
    end
    "tx_apb_map": begin
      apb_map = new(name, vif, cfg);
      return apb_map;
    end
    "tx_bdi_biae": begin
      bdi_biae = new(name, vif, cfg);
      return bdi_biae;
    end
    "tx_biae_take": begin
      biae_take = new(name, vif, cfg);
      return biae_take;
    end
    default: return null;
  endcase
endfunction
