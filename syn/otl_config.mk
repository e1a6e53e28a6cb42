export PLATFORM    = asap7

# Flow top, the whole block or one of its units (make pnr-otl)
OTL_UNIT ?= bdo_otl_top
export DESIGN_NAME = $(OTL_UNIT)

OTL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# SOURCES
export VERILOG_FILES = $(addprefix $(OTL_ROOT)/,$(shell grep -E '^[^#/+-].*\.s?v$$' $(OTL_ROOT)/rtl/bdo_otl.f))
export SDC_FILE = $(OTL_ROOT)/syn/otl_constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# RAM MACROS
# Deskew banks and lane error counters
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram_64x20.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram_64x20.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# NO ADDER MAPPING
export ADDER_MAP_FILE =

# PLACE AND ROUTE
# The block is laid out unit by unit, each unit on its own die with the
# framer's power grid.
ifeq ($(DESIGN_NAME),bdo_otl_rx_deskew)
# The banks have every pin on one edge. On a die sized by utilization the macro
# placer set two banks pin edge to pin edge 4 um apart, so the die is fixed and
# the banks are placed by script, each facing a channel of its own.
export DIE_AREA = 0 0 116 100
export CORE_AREA = 2 2 114 98
export MACRO_PLACEMENT_TCL = $(OTL_ROOT)/syn/otl_deskew_macros.tcl
else
export CORE_UTILIZATION = 40
export CORE_MARGIN = 2
endif
export PDN_TCL = $(OTL_ROOT)/syn/pdn.tcl
export POST_FINAL_REPORT_TCL = $(OTL_ROOT)/syn/pnr_final.tcl
