[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
# Traces come from a simulation of the witness, which is much faster here
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS bdo_pkg.sv bdo_otl_pkg.sv bdo_ram_rf.sv macro_stubs.sv bdo_otl_rx_deskew.sv bdo_formal_otl_deskew.sv --top bdo_formal_otl_deskew
prep -top bdo_formal_otl_deskew
# The bank macros are port stubs here, so their read data is free
setundef -undriven -anyseq

[files]
rtl/bdo_pkg.sv
rtl/bdo_otl_pkg.sv
rtl/bdo_ram_rf.sv
dv/lint/macro_stubs.sv
rtl/bdo_otl_rx_deskew.sv
dv/formal/otl_deskew/bdo_formal_otl_deskew.sv
