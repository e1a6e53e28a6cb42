SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

BUILD_DIR := build
TOP := bdo_top
RTL_LIST := rtl/bdo.f
MACRO_STUBS := dv/lint/macro_stubs.sv
MACROS := fakeregfile_128x64 fakeram_512x8 fakeram7_64x25 ICGx1_ASAP7_75t_R
OTL_TOP := bdo_otl_top
OTL_RTL_LIST := rtl/bdo_otl.f
OTL_MACROS := fakeregfile_64x64 fakeram_64x20 ICGx1_ASAP7_75t_R

# SHIPPED BUILDS
BUILDS := default smpm_tcm smpm
cfg_default := BDO_CFG_DEFAULT
cfg_smpm_tcm := BDO_CFG_SMPM_TCM
cfg_smpm := BDO_CFG_SMPM

# Units whose mutants run with make test
CI_MUTANT_UNITS := line_rx scrambler rx_client trail_engine oh_channels tx ram_arb regs \
  otl_rx_timer otl_rx_lane otl_rx_reorder otl_rx_deskew otl_tx otl_regs
UNITS ?= $(CI_MUTANT_UNITS)

.PHONY: all lint elab test coverage synth breakdown pnr netlist-sim mutants model clean
all: lint elab test

# LINT
lint: $(addprefix lint-verilator-,$(BUILDS) otl) $(addprefix lint-slang-,$(BUILDS) otl)

lint-verilator-otl:
	verilator --lint-only -Wall -f $(OTL_RTL_LIST) $(MACRO_STUBS) --top-module $(OTL_TOP)

lint-slang-otl:
	slang -Werror -f $(OTL_RTL_LIST) $(MACRO_STUBS) --top $(OTL_TOP)

lint-verilator-%:
	verilator --lint-only -Wall -DBDO_BUILD=$(cfg_$*) -f $(RTL_LIST) $(MACRO_STUBS) --top-module $(TOP)

lint-slang-%:
	slang -Werror -DBDO_BUILD=$(cfg_$*) -f $(RTL_LIST) $(MACRO_STUBS) --top $(TOP)

# ELABORATION
# Elaboration reads the design as synthesis does (SYNTHESIS defined, assertions
# ignored) and then looks for latches, loops and bad drivers.
elab: $(addprefix elab-,$(BUILDS) otl)

elab-otl: elab_read = $(addprefix --blackboxed-module ,$(OTL_MACROS)) -f $(OTL_RTL_LIST)
elab-otl: elab_top = $(OTL_TOP)
elab-%: elab_read ?= -DBDO_BUILD=$(cfg_$*) $(addprefix --blackboxed-module ,$(MACROS)) -f $(RTL_LIST)
elab-%: elab_top ?= $(TOP)
elab-%:
	mkdir -p $(BUILD_DIR)/elab
	yosys -q -l $(BUILD_DIR)/elab/$*.log -p " \
	  read_slang --ignore-assertions $(elab_read) $(MACRO_STUBS) --top $(elab_top); \
	  hierarchy -check -top $(elab_top); \
	  proc; \
	  flatten; \
	  check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	! grep -i 'latch inferred' $(BUILD_DIR)/elab/$*.log

# SIMULATION
test:
	scripts/run_tests.sh -o $(BUILD_DIR)/test
	$(if $(strip $(CI_MUTANT_UNITS)),$(MAKE) mutants UNITS="$(CI_MUTANT_UNITS)")

# FORMAL
# Each proof is run by task (prove, cover); sby exits non-zero on a failed or
# undecided proof.
FORMAL_PROOFS := $(notdir $(wildcard dv/formal/*))
formal: $(foreach p,$(FORMAL_PROOFS),formal-$(p)-prove formal-$(p)-cover)

formal-%:
	mkdir -p $(BUILD_DIR)/formal
	sby -f -d $(BUILD_DIR)/formal/$* dv/formal/$(word 1,$(subst -, ,$*))/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) > $(BUILD_DIR)/formal/$*.log 2>&1 \
	  || { tail -n 20 $(BUILD_DIR)/formal/$*.log; exit 1; }; \
	  grep -h 'DONE (PASS' $(BUILD_DIR)/formal/$*.log

# MUTANTS
mutants:
	dv/mutants/run.sh -o $(BUILD_DIR)/mutants $(UNITS)

# COVERAGE
# Every test is built with coverage counters and run, unless COVERAGE_RUN names
# an earlier "scripts/run_tests.sh -c" of every test, whose data is then used.
COVERAGE_RUN ?=
coverage:
	scripts/coverage.sh -o $(BUILD_DIR)/coverage $(if $(COVERAGE_RUN),-d $(COVERAGE_RUN))

# SYNTHESIS
SYN_DIR := $(abspath $(BUILD_DIR)/syn)
flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(SYN_DIR)/$* BDO_CFG=$(cfg_$*)

synth: $(addprefix synth-,$(BUILDS))
	syn/area.sh $(SYN_DIR) $(BUILDS)

synth-%:
	test -d "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	mkdir -p $(SYN_DIR)/$*
	rm -rf $(SYN_DIR)/$*/results $(SYN_DIR)/$*/reports
	$(flow) synth > $(SYN_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(SYN_DIR)/$*/flow.log; exit 1; }
	$(flow) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl > $(SYN_DIR)/$*/report.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/$*/report.log; exit 1; }

include syn/otl_synth.mk

# Module areas of the two SM/PM builds with the hierarchy kept, for the TCM
# breakdown. The flow writes them to synth_stat.txt under $(SYN_DIR)/hier.
breakdown: breakdown-smpm_tcm breakdown-smpm

breakdown-%:
	mkdir -p $(SYN_DIR)/hier/$*
	$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYN_DIR)/hier/$* BDO_CFG=$(cfg_$*) SYNTH_HIERARCHICAL=1 synth \
	  > $(SYN_DIR)/hier/$*/flow.log 2>&1 || { tail -n 30 $(SYN_DIR)/hier/$*/flow.log; exit 1; }
	grep "Chip area for module" $(SYN_DIR)/hier/$*/reports/asap7/bdo_top/base/synth_stat.txt

# PLACE AND ROUTE
# The default build is placed and routed whole, from the synthesis config and SDC.
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
pnr_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(PNR_DIR)/$* BDO_CFG=$(cfg_$*)

pnr: pnr-default

pnr-%:
	test -d "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	$(pnr_flow) finish > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	syn/pnr_report.py $(PNR_DIR)/$*

# NETLIST SIMULATION
# Each block's netlist from make synth runs in Icarus with the platform's RVT
# cell models, read where they lie, and our macro models: the framer's default
# build in loopback, the OTL block in loopback through a lane skew model.
NETLIST := $(SYN_DIR)/default/results/asap7/bdo_top/base/1_2_yosys.v
OTL_NETLIST := $(OTL_SYN_DIR)/flat/results/asap7/bdo_otl_top/base/1_2_yosys.v
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

netlist-sim: netlist-sim-framer netlist-sim-otl

netlist-sim-framer: netlist_file = $(NETLIST)
netlist-sim-framer: netlist_bench = tb_netlist
netlist-sim-otl: netlist_file = $(OTL_NETLIST)
netlist-sim-otl: netlist_bench = tb_otl_netlist

netlist-sim-framer netlist-sim-otl: netlist-sim-%:
	test -f $(netlist_file) || { echo "$(netlist_file) is missing, run make synth first"; exit 1; }
	test -n "$(findstring _SEQ_RVT_,$(CELL_MODELS))" || { echo "no ASAP7 RVT cell models under FLOW_HOME"; exit 1; }
	mkdir -p $(BUILD_DIR)/netlist/$*
	iverilog -g2012 -s $(netlist_bench) -o $(BUILD_DIR)/netlist/$*/$(netlist_bench).vvp $(CELL_MODELS) \
	  $(wildcard rtl/models/*.sv) $(netlist_file) dv/netlist/$(netlist_bench).sv
	vvp -n -l $(BUILD_DIR)/netlist/$*/sim.log $(BUILD_DIR)/netlist/$*/$(netlist_bench).vvp
	grep -q '^NETLIST PASS' $(BUILD_DIR)/netlist/$*/sim.log

# MODEL CHECKING
# Rumur models of the deskew, outside CI (Debian package rumur). A model that
# runs past five minutes fails.
MURPHI_MODELS := $(wildcard dv/murphi/*.m)
model: $(addprefix model-,$(basename $(notdir $(MURPHI_MODELS))))

model-%:
	command -v rumur >/dev/null || { echo "rumur is not installed (Debian package rumur)"; exit 1; }
	mkdir -p $(BUILD_DIR)/model
	rumur --output $(BUILD_DIR)/model/$*.c dv/murphi/$*.m
	gcc -O2 -mcx16 -o $(BUILD_DIR)/model/$* $(BUILD_DIR)/model/$*.c -lpthread
	timeout 300 $(BUILD_DIR)/model/$* > $(BUILD_DIR)/model/$*.log 2>&1 || { tail -n 40 $(BUILD_DIR)/model/$*.log; exit 1; }
	grep -q 'No error found' $(BUILD_DIR)/model/$*.log
	! grep 'hit 0 times' $(BUILD_DIR)/model/$*.log
	grep 'states,' $(BUILD_DIR)/model/$*.log

clean:
	rm -rf $(BUILD_DIR)
