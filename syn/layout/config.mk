# Layout of ehn_slice, layout build, on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = ehn_slice
export DESIGN_NICKNAME = ehn_slice

# Netlist from synthesis, and the slice constraints as they are
LAYOUT_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES is not set)
export SDC_FILE = $(abspath $(LAYOUT_DIR)/../ehn_top.sdc)

# RAM macros that the wrappers place
LAYOUT_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Both corners. The macros have one timing view, used at each.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros have no layout of their own in the kit
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.58

# Keep 5 um around macros, for the wires into the pins along their edges
export MACRO_PLACE_HALO = 5 5

# Move the register files onto the M5 tracks once the macros are placed
export POST_MACRO_PLACE_TCL = $(abspath $(LAYOUT_DIR)/align_macros.tcl)

# Timing repair
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0
