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

# Runs with MACRO_COLUMNS=1 place their memories by syn/macro_place.tcl, in two
# columns at the left and right core edges with the pins facing the core. The
# rows then end 4 um short of each macro, which leaves that much room for the
# wires in front of the pins. The macro placer had set the two register files
# of erh_out and erh_plan pin edge to pin edge under 5 um apart, and the router
# left hundreds of M4 violations there, as it did at the packed register files
# of erh_iter. The same script sets hard blocks in a grid between the columns
# with channels of at least HARD_BLOCK_CHANNEL um, because the macro placer
# packed the eight erh_siso blocks of erh_iter too closely for global routing.
MACRO_COLUMNS ?= 0
ifeq ($(MACRO_COLUMNS),1)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl
export MACRO_COLUMN_GAP ?= 2
export MACRO_ROWS_HALO_X ?= 4
export HARD_BLOCK_ROWS ?= 2
export HARD_BLOCK_CHANNEL ?= 15
endif

# A run that serves as a hard block of a larger one keeps its wires and power
# grid at M5 and below, so that the parent's M6 stripes can cross it.
HARD_BLOCK ?= 0
ifeq ($(HARD_BLOCK),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# abstracts of the hard blocks that a run instantiates, from their own runs,
# several joined by +
HARD_BLOCK_RUNS ?=
HARD_BLOCK_DIRS = $(foreach r,$(subst +, ,$(HARD_BLOCK_RUNS)),$(WORK_HOME)/results/asap7/erh/$(r))
ifneq ($(HARD_BLOCK_RUNS),)
export ADDITIONAL_LEFS += $(foreach d,$(HARD_BLOCK_DIRS),$(wildcard $(d)/erh_*.lef))
export ADDITIONAL_GDS = $(foreach d,$(HARD_BLOCK_DIRS),$(d)/6_final.gds)
export PDN_TCL = $(SYN_DIR)pdn_hard_blocks.tcl
endif

# slow corner for optimization, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
	$(foreach d,$(HARD_BLOCK_DIRS),$(wildcard $(d)/erh_*_WC.lib))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) \
	$(foreach d,$(HARD_BLOCK_DIRS),$(wildcard $(d)/erh_*_BC.lib))

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0

# hooks
export POST_FLOORPLAN_TCL = $(SYN_DIR)reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff.tcl
export POST_CTS_TCL = $(SYN_DIR)hold_repair.tcl
