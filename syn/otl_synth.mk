# OTL4.4 SYNTHESIS
# bdo_otl_top is synthesized flat and timed before placement with the framer's
# report script, and again with the hierarchy kept for the area of each unit.
# Included by the Makefile after BUILD_DIR is set.
OTL_SYN_DIR := $(abspath $(BUILD_DIR)/syn/otl)
OTL_SYN_PATH := reports/asap7/bdo_otl_top/base
otl_flow = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/otl_config.mk

.PHONY: synth-otl breakdown-otl
synth: synth-otl
breakdown: breakdown-otl

synth-otl:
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
	    if (value["setup_slack_wc"] + 0 < 0) print "negative setup slack before placement: otl" }' \
	  $(OTL_SYN_DIR)/flat/$(OTL_SYN_PATH)/bdo_synth_summary.txt

# Module areas, macros included, with the hierarchy kept
breakdown-otl:
	test -d "$(FLOW_HOME)" || { echo "FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	mkdir -p $(OTL_SYN_DIR)/hier
	rm -rf $(OTL_SYN_DIR)/hier/results $(OTL_SYN_DIR)/hier/reports
	$(otl_flow) WORK_HOME=$(OTL_SYN_DIR)/hier SYNTH_HIERARCHICAL=1 synth \
	  > $(OTL_SYN_DIR)/hier/flow.log 2>&1 || { tail -n 30 $(OTL_SYN_DIR)/hier/flow.log; exit 1; }
	grep "Chip area for module" $(OTL_SYN_DIR)/hier/$(OTL_SYN_PATH)/synth_stat.txt
