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

# The register files have their pins in a narrow strip at one edge beside
# their own power straps. At a halo of 2 um the router left 1,081 violations,
# nearly all at pins that faced another macro, so the halo is 5 um.
export MACRO_PLACE_HALO = 5 5

# slow corner for the steps, both corners for the reports
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.65

# The reset net is buffered by the placement steps, so its recovery and
# removal checks start with the clock tree.
export PRE_CTS_TCL = $(LAYOUT_DIR)/time_resets.tcl

# slack at both corners and unrouted nets for syn/layout_report.py
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/layout_checks.tcl
