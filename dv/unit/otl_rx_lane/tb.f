rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_otl_rx_timer.sv
rtl/bdo_otl_rx_lane.sv
dv/unit/otl_rx_lane/otl_rx_lane_tb_pkg.sv
dv/unit/otl_rx_lane/tb_otl_rx_lane.sv
