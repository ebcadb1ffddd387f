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
# Hierarchy is kept at the unit boundaries only, so the area report is per
# unit while the Booth and lane instances inside a unit are mapped together.
# The slang front end names each instance's module after its path.
LOR_UNITS = afe_if rxfront ec next ffe slicer lms ted seq mon csr
export SYNTH_HIERARCHICAL = 0
export SYNTH_KEEP_MODULES = $(foreach unit,$(LOR_UNITS),lor_$(unit)$$lor_top.u_$(unit))

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
