rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_otl_rx_lane.sv
dv/formal/otl_lane/bdo_formal_otl_lane.sv
dv/formal/otl_lane/tb_formal_otl_lane.sv
