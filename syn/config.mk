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

# Hold and setup repair aim 100 ps past zero (the SDC's unit), and hold repair
# keeps that much setup slack. The clock tree times some 80 ps faster after
# extraction than on estimated wires, and the port paths feel it in full
# because the virtual clock stays put. With a 50 ps hold margin five output
# ports missed hold at BC after route, and with no setup margin an input path
# to the store-address pipe went from +79 ps after global routing to -14 ps.
export HOLD_SLACK_MARGIN = 100
export SETUP_SLACK_MARGIN = 100

# Before clock-tree synthesis the port delays move to a clock that stands for
# the tree beyond the ports (boundary.tcl). The final report adds setup at WC
# and hold at BC.
export PRE_CTS_TCL = $(SYN_DIR)boundary.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)corner_report.tcl
