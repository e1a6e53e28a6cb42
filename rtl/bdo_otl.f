rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_reset_sync.sv
rtl/bdo_ram_sp.sv
rtl/bdo_ram_rf.sv
rtl/bdo_clock_gate.sv
rtl/bdo_otl_rx_timer.sv
rtl/bdo_otl_rx_lane.sv
rtl/bdo_otl_rx_reorder.sv
rtl/bdo_otl_rx_deskew.sv
rtl/bdo_otl_tx.sv
rtl/bdo_otl_regs.sv
rtl/bdo_otl_top.sv
