# bdo_otl_tx against its M052 copy, where the placement default is all ones

[gold]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module ICGx1_ASAP7_75t_R rtl/bdo_pkg.sv rtl/bdo_otl_pkg.sv rtl/bdo_clock_gate.sv rtl/bdo_otl_tx.sv macro_stubs.sv --top bdo_otl_tx
prep -top bdo_otl_tx

[gate]
read_slang -DSYNTHESIS --ignore-assertions --blackboxed-module ICGx1_ASAP7_75t_R rtl/bdo_pkg.sv rtl/bdo_otl_pkg.sv rtl/bdo_clock_gate.sv mutant/bdo_otl_tx.sv macro_stubs.sv --top bdo_otl_tx
prep -top bdo_otl_tx

# The lane buffer and the wiring of its read and bit multiplexing are left unmatched. The read
# and lane registers are then proved with their whole input cone, instead of one partition for
# every buffer bit.
[match bdo_otl_tx]
gold-nomatch buffer
gold-nomatch drain_words
gold-nomatch block_words
gold-nomatch phy_words

# One partition per net
[collect bdo_otl_tx]
join *

# Every register output is still a match point, so no partition holds more than one register
# stage and each proof closes at induction length 1. Depth 2 leaves one step to spare.
[strategy sat]
use sat
depth 2
# The read multiplexer and the lane rotation take about half a minute each with SAT and a few
# seconds with yices, so they are left to the sby strategy.
noapply bdo_otl_tx.read_blocks
noapply bdo_otl_tx.lanes

[strategy sby]
use sby
depth 2
engine smtbmc yices
