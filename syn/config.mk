# =============================================================================
# config.mk : OpenROAD flow settings for both builds
# =============================================================================

BUILD ?= 6p

BVR_SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BVR_ROOT     := $(abspath $(BVR_SYN_DIR)/..)
BVR_FILELIST := $(BVR_ROOT)/rtl/bvr_$(BUILD).f

ifeq ($(wildcard $(BVR_FILELIST)),)
$(error no file list for BUILD=$(BUILD), expected 6p or 4p2)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM             = asap7
export DESIGN_NAME          = bvr_vrc_$(BUILD)
export DESIGN_NICKNAME      = bvr_vrc_$(BUILD)
export VERILOG_FILES        = $(addprefix $(BVR_ROOT)/,$(filter-out +%,$(shell cat $(BVR_FILELIST))))
export VERILOG_INCLUDE_DIRS = $(BVR_ROOT)/rtl/include
export SDC_FILE             = $(BVR_SYN_DIR)/constraints.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# Full adders are left unmapped to the ASAP7 FA cells, so every adder keeps
# the flow's Kogge-Stone carry network.
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export ADDER_MAP_FILE       =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
export PLACE_DENSITY        = 0.60

export NUM_CORES           ?= 4
