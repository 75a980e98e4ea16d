# OpenROAD flow configuration of one Froe-DFT unit (FR_UNIT), ASAP7 RVT

export PLATFORM = asap7
export DESIGN_NAME = $(FR_UNIT)
export DESIGN_NICKNAME = $(FR_UNIT)

# Netlist and constraints
# The flow starts from the make synth netlist of the unit, so that layout and
# the synthesis figures share one recipe. The RAM array of a collar stays
# outside, its pins are ports of the unit as in make synth.
export SYNTH_NETLIST_FILES = $(FR_PNR_DIR)/netlist/$(FR_UNIT).v
export SDC_FILE = $(FR_ROOT)/pnr/fr_unit.sdc

# Corners
# Setup and hold are repaired and signed off at both the slow and fast corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# A collar has about one port per cell, a group mux more than three and the
# core wrapper about three for every four cells, so their cores are sized for
# the pins rather than for the cells.
FR_UTILIZATION_fr_coll = 8
FR_UTILIZATION_fr_grp = 6
FR_UTILIZATION_fr_wrap = 8
export CORE_UTILIZATION = $(or $(FR_UTILIZATION_$(FR_UNIT)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
