# Layout of one unit from its synthesized netlist, on ASAP7

LAYOUT_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
LAYOUT_UNIT  ?= dsg_wr
LAYOUT_BUILD ?= large

export PLATFORM            = asap7
export DESIGN_NAME         = $(LAYOUT_UNIT)
export DESIGN_NICKNAME     = $(LAYOUT_UNIT)_$(LAYOUT_BUILD)
export SYNTH_NETLIST_FILES = $(LAYOUT_ROOT)/build/syn/$(LAYOUT_BUILD)/$(LAYOUT_UNIT)/$(LAYOUT_UNIT).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(LAYOUT_ROOT)/syn/dsg_unit.sdc

# Time at the slow corner and check hold at the fast one
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION  = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# RAM macros, where the unit has any
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
