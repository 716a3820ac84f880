# Layout settings for the OpenROAD flow

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# Design
export PLATFORM = asap7
export DESIGN_NAME ?= hfg_booker
export SDC_FILE = $(SYN_DIR)constraints.sdc

# Slow corner for the build, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the RAM wrappers can choose
MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros are abstracts with no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement. The reset synchronizer alone is too small for a core
# sized by utilization, so it gets a fixed one.
ifeq ($(DESIGN_NAME),hfg_reset_sync)
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Recovery and removal are timed from the reset tree on, which the repair
# after global placement builds
export PRE_FLOORPLAN_TCL = $(SYN_DIR)reset_checks_off.tcl
export POST_RESIZE_TCL = $(SYN_DIR)reset_checks_on.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(SYN_DIR)reset_checks_on.tcl
export PRE_CTS_TCL = $(SYN_DIR)reset_checks_on.tcl

# Sign-off figures after the final report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl
