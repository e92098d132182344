# Layout of one lane with its shared control (NUM_LANES=1, 4 tracks, 10 taps)
# under the stock flow. make pnr passes the synthesized netlist and the
# flow's work folder.

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export DESIGN_NAME = rft_rdc
export DESIGN_NICKNAME = rft_rdc_l1
export PLATFORM = asap7

export SDC_FILE = $(LAYOUT_DIR)/constraints.sdc

# register files of the lane
LAYOUT_MACROS = fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# The register files stand in columns on the west and east core edges with
# their pin edges facing the cells (macro_place.tcl), so the pins go on the
# north and south edges. The macro placer finds every macro fixed and leaves
# them.
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_place.tcl
export MACRO_PLACE_HALO = 2 2
export PLACE_PINS_ARGS = -exclude left:* -exclude right:*

# Rows keep 3 um off the pin edges, and the grid's halo on that side keeps
# the M5 straps as far off (pdn.tcl).
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 2
export PDN_TCL = $(LAYOUT_DIR)/pdn.tcl

# slow corner for the steps, both corners for the reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The core is taller than wide so that one column on each side holds every
# register file with room to spare. At 55% the layout closed with an aspect
# of 1.25 and of 1.4, and at 1.4 the taller east column leaves 16 um (7%) of
# the core height free, so a smaller netlist still fits one column.
export CORE_UTILIZATION = 55
export CORE_ASPECT_RATIO = 1.4
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.65

# The reset net is buffered by the placement steps, so its recovery and
# removal checks start with the clock tree.
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_resets.tcl

# Hold is repaired to 20 ps above zero rather than to zero. The survivor
# macros' write pins have a 50 ps hold time, and a repair to exactly zero left
# a path from the ACS ring into one of them at -0.3 ps at the fast corner
# after the router's final timing.
export HOLD_SLACK_MARGIN = 20

# slack at both corners and unrouted nets for syn/layout_report.py
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_checks.tcl
