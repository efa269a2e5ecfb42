# Layout of one unit from its synthesized netlist, on ASAP7

LAYOUT_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
LAYOUT_UNIT  ?= dsg_wr
LAYOUT_BUILD ?= large
LAYOUT_RUN   ?= $(LAYOUT_UNIT)

export PLATFORM            = asap7
export DESIGN_NAME         = $(LAYOUT_UNIT)
export DESIGN_NICKNAME     = $(LAYOUT_RUN)_$(LAYOUT_BUILD)
export SYNTH_NETLIST_FILES = $(LAYOUT_ROOT)/build/syn/$(LAYOUT_BUILD)/$(LAYOUT_RUN)/$(LAYOUT_UNIT).v
export VERILOG_FILES       = $(SYNTH_NETLIST_FILES)
export SDC_FILE            = $(LAYOUT_ROOT)/syn/dsg_unit.sdc

# Time at the slow corner and check hold at the fast one
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# A unit is placed at 45% utilization unless its port bits need a longer die
# edge than that core gives, as in dsg_agc, dsg_agc_sec and dsg_rd_ctl, whose
# zone set port alone has over 1,100 bits. Such a core is made larger until its
# edge holds the pins, and a core is never under 10 um a side. A second attempt
# at a unit may set its own utilization and density.
export CORE_MARGIN       = 2
export CORE_ASPECT_RATIO = 1
ifeq ($(origin CORE_UTILIZATION),undefined)
CORE_UTILIZATION := $(shell python3 $(LAYOUT_ROOT)/syn/layout/floorplan.py $(SYNTH_NETLIST_FILES) $(LAYOUT_UNIT) $(CORE_MARGIN))
ifeq ($(CORE_UTILIZATION),)
$(error no core utilization for $(LAYOUT_UNIT), see the message of syn/layout/floorplan.py above)
endif
endif
PLACE_DENSITY ?= 0.60
export CORE_UTILIZATION
export PLACE_DENSITY

# RAM macros, where the unit has any
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Take the LEF and Liberty of every RAM macro that the netlist places
LAYOUT_MACROS := $(sort $(shell sed -n -E 's/^[[:space:]]*((fakeram|fakeregfile)[A-Za-z0-9_]*)[[:space:]].*/\1/p' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Write the sign-off figures of each corner after the final report
export POST_FINAL_REPORT_TCL = $(LAYOUT_ROOT)/syn/layout/signoff_report.tcl
