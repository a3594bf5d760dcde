# OpenROAD flow settings for the layout build

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export DESIGN_NAME = jy_c2c
export DESIGN_NICKNAME = jy_c2c
export PLATFORM = asap7

# The netlist comes from synthesis outside the flow (SYNTH_NETLIST_FILES)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)/jy_c2c.sdc

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC

# RAM macros
RAM_MACROS ?= fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros have no GDS in the platform
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and macro placement. Pins take every track, because the lane and AXI ports
# need more pin positions than the die edge has at every second track
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 4
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export SIGNOFF_MACRO_HALO = $(MACRO_PLACE_HALO)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair at the fast corner
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# Hooks: reset pins timed from placement on, and the sign-off figures after the final report
export POST_FLOORPLAN_TCL = $(SYN_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
