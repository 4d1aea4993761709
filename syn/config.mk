# OpenROAD-flow-scripts design configuration of either top on ASAP7

DMN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DMN_TOP ?= dmn_top_covariance

export DESIGN_NAME = $(DMN_TOP)
export DESIGN_NICKNAME = $(DMN_TOP)
export PLATFORM = asap7

# The layout starts from a netlist given as SYNTH_NETLIST_FILES; the sources
# are named for the flow's own checks. The macros come from their own views.
DMN_SOURCES := $(filter-out rtl/macros/%,$(shell sed -e 's#//.*##' $(DMN_ROOT)/rtl/$(DMN_TOP).f))
export VERILOG_FILES = $(addprefix $(DMN_ROOT)/,$(DMN_SOURCES))
export SDC_FILE = $(DMN_ROOT)/syn/constraints.sdc

# RAM macros
DMN_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(DMN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DMN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Timing repair works on every failing endpoint, not only the worst share
export TNS_END_PERCENT = 100

# Hold is repaired to 20 ps above zero. Without a margin, the routed skew
# inside the engine's gated clock tree left a hold path 6.1 ps short at BC.
export HOLD_SLACK_MARGIN = 20

# The final report gives the worst slacks over both corners; this adds them
# corner by corner
export POST_FINAL_REPORT_TCL = $(DMN_ROOT)/syn/corner_slack.tcl
