export PLATFORM    = asap7
export DESIGN_NAME = bdo_otl_top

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
