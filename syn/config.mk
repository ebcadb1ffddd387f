# OpenROAD flow configuration for lor_top on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = lor_top
export DESIGN_NICKNAME = lor_top

export VERILOG_FILES = $(LOR_SOURCES)
export VERILOG_DEFINES = $(LOR_DEFINES)
export SDC_FILE = $(LOR_REPO)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
