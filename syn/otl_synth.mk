# OTL4.4 SYNTHESIS
# bdo_otl_top is synthesized flat and timed before placement with the framer's
# report script, and again with the hierarchy kept for the area of each unit.
# Included by the Makefile after BUILD_DIR is set.
OTL_SYN_DIR := $(abspath $(BUILD_DIR)/syn/otl)
OTL_SYN_PATH := reports/asap7/bdo_otl_top/base
otl_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/otl_config.mk

.PHONY: synth-otl synth-otl-hier breakdown-otl pnr-otl
synth: synth-otl
breakdown: breakdown-otl

synth-otl: synth-otl-hier
	test -d "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	mkdir -p $(OTL_SYN_DIR)/flat
	rm -rf $(OTL_SYN_DIR)/flat/results $(OTL_SYN_DIR)/flat/reports
	$(otl_flow) WORK_HOME=$(OTL_SYN_DIR)/flat synth > $(OTL_SYN_DIR)/flat/flow.log 2>&1 \
	  || { tail -n 30 $(OTL_SYN_DIR)/flat/flow.log; exit 1; }
	$(otl_flow) WORK_HOME=$(OTL_SYN_DIR)/flat run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
	  > $(OTL_SYN_DIR)/flat/report.log 2>&1 || { tail -n 30 $(OTL_SYN_DIR)/flat/report.log; exit 1; }
	awk 'BEGIN { split("total_area cell_area macro_area setup_slack_wc reset_data_slack_wc other_slack_wc", keys) } \
	  { value[$$1] = $$2 } \
	  END { for (i = 1; i <= 6; i++) { if (!(keys[i] in value)) { print "missing " keys[i]; exit 1 } } \
	    printf "otl total %s um2, cells %s um2, macros %s um2, WC setup slack %s ps (released reset %s ps, other paths %s ps)\n", \
	      value["total_area"], value["cell_area"], value["macro_area"], value["setup_slack_wc"], \
	      value["reset_data_slack_wc"], value["other_slack_wc"]; \
	    if (value["setup_slack_wc"] + 0 < 0) { print "negative setup slack before placement: otl"; exit 1 } }' \
	  $(OTL_SYN_DIR)/flat/$(OTL_SYN_PATH)/bdo_synth_summary.txt
	awk 'BEGIN { split("rx_lane rx_timer rx_reorder rx_deskew tx regs top", order) } \
	  /^=== / { unit = ""; if ($$2 == "design") next; split($$2, name, "$$"); \
	    unit = name[2]; sub(/^bdo_otl_top\.?/, "", unit); sub(/[.[].*/, "", unit); \
	    sub(/^u_/, "", unit); if (unit == "g_phy") { unit = "rx_lane"; lanes++ } if (unit == "") unit = "top"; next } \
	  unit != "" && $$3 == "cells" { cells[unit] += $$1 } \
	  unit != "" && $$3 ~ /^fake/ { macros[unit] += $$1 } \
	  unit != "" && /Chip area for module/ { area[unit] += $$NF } \
	  END { print "otl area per unit, hierarchy kept, macros at their Liberty area"; \
	    printf "%-12s %8s %10s %7s\n", "unit", "cells", "area_um2", "macros"; \
	    for (i = 1; i <= 7; i++) { if (!(order[i] in area)) { print "missing unit " order[i]; exit 1 } \
	      printf "%-12s %8d %10.1f %7d\n", order[i], cells[order[i]], area[order[i]], macros[order[i]] } \
	    if (lanes != 20) { print "expected 20 receive lanes, found " lanes; exit 1 } }' \
	  $(OTL_SYN_DIR)/hier/$(OTL_SYN_PATH)/synth_stat.txt

# Hierarchy kept: module areas, macros included
synth-otl-hier:
	test -d "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	mkdir -p $(OTL_SYN_DIR)/hier
	rm -rf $(OTL_SYN_DIR)/hier/results $(OTL_SYN_DIR)/hier/reports
	$(otl_flow) WORK_HOME=$(OTL_SYN_DIR)/hier SYNTH_HIERARCHICAL=1 synth \
	  > $(OTL_SYN_DIR)/hier/flow.log 2>&1 || { tail -n 30 $(OTL_SYN_DIR)/hier/flow.log; exit 1; }

breakdown-otl: synth-otl-hier
	grep "Chip area for module" $(OTL_SYN_DIR)/hier/$(OTL_SYN_PATH)/synth_stat.txt

# OTL4.4 PLACE AND ROUTE
# bdo_otl_top synthesizes to about 108,000 cells, so it is laid out unit by
# unit, one receive lane standing for all 20, smallest first. Each unit is
# the flow's top with the block's config and SDC.
OTL_UNITS ?= bdo_otl_rx_timer bdo_otl_rx_lane bdo_otl_regs bdo_otl_rx_deskew bdo_otl_tx \
  bdo_otl_rx_reorder
OTL_PNR_DIR := $(abspath $(BUILD_DIR)/pnr/otl)

pnr: pnr-otl

# Two layout runs side by side do not fit in memory, so make pnr lays out the
# framer first and reports both blocks in one table.
ifneq ($(filter pnr,$(MAKECMDGOALS)),)
pnr-otl: | pnr-default
otl_pnr_report_dirs = $(PNR_DIR)/default
endif

pnr-otl:
	test -d "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	for unit in $(OTL_UNITS); do \
	  rm -rf $(OTL_PNR_DIR)/$$unit; \
	  mkdir -p $(OTL_PNR_DIR)/$$unit; \
	  $(otl_flow) OTL_UNIT=$$unit WORK_HOME=$(OTL_PNR_DIR)/$$unit finish > $(OTL_PNR_DIR)/$$unit/flow.log 2>&1 \
	    || { tail -n 30 $(OTL_PNR_DIR)/$$unit/flow.log; echo "layout of $$unit failed"; exit 1; }; \
	done
	syn/pnr_report.py $(otl_pnr_report_dirs) $(addprefix $(OTL_PNR_DIR)/,$(OTL_UNITS))
