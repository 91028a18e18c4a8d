# One layout configuration for every block that make pnr lays out. DESIGN_NAME,
# LAYOUT_MACROS and the netlist come from the Makefile.

LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM    = asap7
export DESIGN_NAME ?= fme_regfile
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE    = $(LAYOUT_DIR)fme_layout.sdc

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros
LAYOUT_MACROS ?=
export ADDITIONAL_LEFS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# unit blocks carry wide interfaces, so pins take every track
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# input ports that face the block's own pins, by name pattern
export LAYOUT_CHIP_INPUTS ?=

# hold is repaired at the fast corner with a margin, because the clock tree is
# built at the slow one
export HOLD_SLACK_MARGIN  = 40
export SETUP_SLACK_MARGIN = 0

# the port delays are tied to a register of the tree before repair
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(LAYOUT_DIR)post_cts.tcl
