// CHAN TEST REGISTRY

`include "../model/bdo_chan_model.svh"
`include "tests/chan_base.svh"
`include "tests/chan_plm.svh"
`include "tests/chan_ftfl.svh"
`include "tests/chan_aps.svh"
`include "tests/chan_gcc_rx.svh"
`include "tests/chan_gcc_tx.svh"
`include "tests/chan_lof_modes.svh"
`include "tests/chan_tcm_remove.svh"
`include "tests/chan_ais_frames.svh"
`include "tests/chan_irq.svh"
`include "tests/chan_defect_edges.svh"
`include "tests/chan_smpm_quiet.svh"
`include "tests/chan_tsf_actions.svh"
`include "tests/chan_psi_window.svh"

function automatic bdo_test_base create_chan_test(input string name, input virtual bdo_tb_if vif,
                                                  input bdo_cfg_t cfg);
  chan_plm          plm;
  chan_ftfl         ftfl;
  chan_aps          aps;
  chan_gcc_rx       gcc_rx;
  chan_gcc_tx       gcc_tx;
  chan_lof_modes    lof_modes;
  chan_tcm_remove   tcm_remove;
  chan_ais_frames   ais_frames;
  chan_irq          irq;
  chan_defect_edges defect_edges;
  chan_smpm_quiet   smpm_quiet;
  chan_tsf_actions  tsf_actions;
  chan_psi_window   psi_window;
  case (name)
    "chan_plm": begin
      plm = new(name, vif, cfg);
      return plm;
    end
    "chan_ftfl": begin
      ftfl = new(name, vif, cfg);
      return ftfl;
    end
    "chan_aps": begin
      aps = new(name, vif, cfg);
      return aps;
    end
    "chan_gcc_rx": begin
      gcc_rx = new(name, vif, cfg);
      return gcc_rx;
    end
    "chan_gcc_tx": begin
      gcc_tx = new(name, vif, cfg);
      return gcc_tx;
    end
    "chan_lof_modes", "chan_lom_modes": begin
      lof_modes = new(name, vif, cfg);
      return lof_modes;
    end
    "chan_tcm_remove": begin
      tcm_remove = new(name, vif, cfg);
      return tcm_remove;
    end
    "chan_ais_frames": begin
      ais_frames = new(name, vif, cfg);
      return ais_frames;
    end
    "chan_irq": begin
      irq = new(name, vif, cfg);
      return irq;
    end
    "chan_defect_edges": begin
      defect_edges = new(name, vif, cfg);
      return defect_edges;
    end
    "chan_smpm_quiet": begin
      smpm_quiet = new(name, vif, cfg);
      return smpm_quiet;
    end
    "chan_tsf_actions": begin
      tsf_actions = new(name, vif, cfg);
      return tsf_actions;
    end
    "chan_psi_window": begin
      psi_window = new(name, vif, cfg);
      return psi_window;
    end
    default: return null;
  endcase
endfunction
