# Saltpan-LSU layout settings for OpenROAD-flow-scripts on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = sp_lsu
export DESIGN_NICKNAME = sp_lsu

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(SYN_DIR)constraints.sdc

# SRAM macros of the cache arrays
SRAM_MACROS = fakeram7_128x64 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners. The macro libraries are in ns and the cell libraries
# in ps, so the cell libraries come first.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The core is sized from the cell and macro area.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Repair margins in ps, the SDC's unit. Hold repair aims 20 ps past zero on
# every path, for the drift of internal paths from estimated to extracted
# wires, and the port paths get their own margin through the minimum port
# delays (boundary.tcl). Setup repair aims 100 ps past zero, and hold repair
# keeps that much setup slack.
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 100

# A constant that drives a unit output keeps its tie cell in the unit, so the
# unit's module keeps the driver of that output
export SKIP_REPAIR_TIE_FANOUT = 1

# From clock-tree synthesis on, the port delays count from our own tree's
# arrival at each corner, chosen again after each new estimate or extraction
# of the wires (boundary.tcl). The tree is built with the kept registers
# released for it (clock_tree.tcl, which also sources boundary.tcl), because
# a dont_touch register keeps its unit's tree out of the balancing. The final
# report adds setup at WC and hold at BC.
export PRE_CTS_TCL = $(SYN_DIR)clock_tree.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)boundary.tcl
export PRE_FINAL_REPORT_TCL = $(SYN_DIR)boundary.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
