[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 76
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS bdo_pkg.sv bdo_oh_extract.sv bdo_formal_service.sv bdo_formal_service_builds.sv --top bdo_formal_service_builds
cover: read_slang -DFORMAL -DFORMAL_COVER -DSYNTHESIS bdo_pkg.sv bdo_oh_extract.sv bdo_formal_service.sv bdo_formal_service_builds.sv --top bdo_formal_service_builds
prep -top bdo_formal_service_builds

# Cover prefix
# The fixed line of the builds harness is simulated from reset for PREFIX_CYCLES
# cycles, once with every assumption checked as an assertion and once to write
# the last state back as the initial state of the cover run.
cover: async2sync
cover: chformal -lower
cover: design -save model
cover: chformal -assume -assume2assert
cover: sim -clock clk -n 1026 -assert -q
cover: design -load model
cover: sim -clock clk -n 1026 -w -q

[files]
rtl/bdo_pkg.sv
rtl/bdo_oh_extract.sv
dv/formal/service/bdo_formal_service.sv
dv/formal/service/bdo_formal_service_builds.sv
