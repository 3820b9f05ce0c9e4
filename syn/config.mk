# DESIGN_NAME, FLOW_VARIANT and SYNTH_NETLIST_FILES come from the make call of each run
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME = erh
export DESIGN_NAME ?= erh_top

export VERILOG_FILES = $(sort $(wildcard $(SYN_DIR)../rtl/units/*.v $(SYN_DIR)../rtl/common/*.v))
export VERILOG_INCLUDE_DIRS = $(SYN_DIR)../rtl/include
export SDC_FILE = $(SYN_DIR)erh_top.sdc

# memory macros
MACROS = fakeram7_256x32 fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0

export POST_FLOORPLAN_TCL = $(SYN_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl
export POST_CTS_TCL = $(SYN_DIR)hold_repair.tcl
