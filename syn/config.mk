# OpenROAD-flow-scripts design configuration of dmn_top_covariance on ASAP7

DMN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME = dmn_top_covariance
export DESIGN_NICKNAME = dominica_aud
export PLATFORM = asap7

# Sources from the design's file list; the macros come from their own views
DMN_SOURCES := $(filter-out rtl/macros/%,$(shell sed -e 's#//.*##' $(DMN_ROOT)/rtl/dmn_top_covariance.f))
export VERILOG_FILES = $(addprefix $(DMN_ROOT)/,$(DMN_SOURCES))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(DMN_ROOT)/syn/constraints.sdc

# RAM macros
DMN_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(DMN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DMN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners: slow for synthesis and timing, fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export SYNTH_HIERARCHICAL = 1
