[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS bdo_pkg.sv bdo_otl_pkg.sv bdo_otl_rx_lane.sv bdo_formal_otl_lane.sv --top bdo_formal_otl_lane
prep -top bdo_formal_otl_lane

[files]
rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_otl_rx_lane.sv
dv/formal/otl_lane/bdo_formal_otl_lane.sv
