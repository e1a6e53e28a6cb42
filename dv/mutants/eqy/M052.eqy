# bdo_otl_tx against its M052 copy, where the placement default is all ones

[gold]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module ICGx1_ASAP7_75t_R rtl/bdo_pkg.sv rtl/bdo_otl_pkg.sv rtl/bdo_clock_gate.sv rtl/bdo_otl_tx.sv macro_stubs.sv --top bdo_otl_tx
prep -top bdo_otl_tx

[gate]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module ICGx1_ASAP7_75t_R rtl/bdo_pkg.sv rtl/bdo_otl_pkg.sv rtl/bdo_clock_gate.sv mutant/bdo_otl_tx.sv macro_stubs.sv --top bdo_otl_tx
prep -top bdo_otl_tx

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
