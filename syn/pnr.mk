# OpenROAD flow configuration for the layout on ASAP7
# LOR_SIZE selects the reduced (default) or full design and LOR_UNIT one unit
# instead of lor_top, see the README.
LOR_REPO := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LOR_SIZE ?= reduced
LOR_UNIT ?= lor_top

export PLATFORM = asap7
export DESIGN_NAME = $(LOR_UNIT)
export DESIGN_NICKNAME = $(LOR_UNIT)_$(LOR_SIZE)

export VERILOG_FILES = $(addprefix $(LOR_REPO)/,$(shell grep -v '^[+/-]' $(LOR_REPO)/rtl/lor_full.f))
export VERILOG_DEFINES = $(if $(filter reduced,$(LOR_SIZE)),-DLOR_REDUCED)
export SDC_FILE = $(LOR_REPO)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 0

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60

# Hold repair after clock tree synthesis and global routing aims 20 ps above
# zero, because the extracted parasitics of a routed block can give about
# 11 ps less removal slack than the global-route estimate
export HOLD_SLACK_MARGIN = 20
