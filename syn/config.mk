# =============================================================================
# config.mk : OpenROAD flow settings for builds and units
# =============================================================================

BUILD ?= 6p
UNIT  ?=

BVR_SYN_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BVR_ROOT     := $(abspath $(BVR_SYN_DIR)/..)
BVR_FILELIST := $(BVR_ROOT)/rtl/bvr_$(BUILD).f

ifeq ($(wildcard $(BVR_FILELIST)),)
$(error no file list for BUILD=$(BUILD), expected 6p or 4p2)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# UNIT names one module that bvr_top instantiates (comp for bvr_comp), laid
# out alone with the build's rail count. Left empty, the whole build is taken.
BVR_RAILS_6p  := 1
BVR_RAILS_4p2 := 2

# The input synchronizer takes the rail enables, stage faults and
# shoot-through flags.
BVR_SYNC_WIDTH_6p  := 13
BVR_SYNC_WIDTH_4p2 := 14

export PLATFORM             = asap7
ifeq ($(UNIT),)
export DESIGN_NAME          = bvr_vrc_$(BUILD)
export DESIGN_NICKNAME      = bvr_vrc_$(BUILD)
else
export DESIGN_NAME          = bvr_$(UNIT)
export DESIGN_NICKNAME      = bvr_$(UNIT)_$(BUILD)
ifeq ($(UNIT),sync)
export VERILOG_TOP_PARAMS   = WIDTH $(BVR_SYNC_WIDTH_$(BUILD))
else ifneq ($(UNIT),reset_sync)
export VERILOG_TOP_PARAMS   = RAILS $(BVR_RAILS_$(BUILD))
endif
endif
ifeq ($(UNIT),)
export VERILOG_FILES        = $(addprefix $(BVR_ROOT)/,$(filter-out +%,$(shell cat $(BVR_FILELIST))))
else
# A unit reads only its own files, so that a change elsewhere in the RTL does
# not start its layout again.
BVR_UNIT_FILES_frontend := bvr_frontend bvr_fe_chan
BVR_UNIT_FILES_protect  := bvr_protect bvr_prot_share
BVR_UNIT_FILES          := $(or $(BVR_UNIT_FILES_$(UNIT)),$(basename $(notdir \
                           $(wildcard $(BVR_ROOT)/rtl/bvr_$(UNIT).v $(BVR_ROOT)/rtl/bvr_$(UNIT)_*.v))))
export VERILOG_FILES        = $(foreach file,$(BVR_UNIT_FILES),$(BVR_ROOT)/rtl/$(file).v)
endif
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
# The two synchronizers hold a few dozen flops, so they get a fixed core
# that the power grid fits.
ifneq ($(filter $(UNIT),sync reset_sync),)
export DIE_AREA             = 0 0 20 20
export CORE_AREA            = 2 2 18 18
else
export CORE_UTILIZATION     = 40
export CORE_ASPECT_RATIO    = 1
export CORE_MARGIN          = 2
endif
export PLACE_DENSITY        = 0.60

# The units fill 40 percent of their core, and their tightest paths are short
# in the RTL (flop to port, or a few gates from port to port), so placement
# is neither timing nor routability driven, which shortens their runs.
ifneq ($(UNIT),)
export GPL_TIMING_DRIVEN      = 0
export GPL_ROUTABILITY_DRIVEN = 0
endif

# The DPWM and the register block drive unit outputs whose budgets leave
# them under 50 ps after global route (the gate pins' pin-to-pin checks, the
# latch strobes, the clear pulses and the window settings), and detailed
# routing has cost such paths up to 30 ps. Their timing repair therefore
# works to 50 ps of slack.
ifneq ($(filter $(UNIT),dpwm regs),)
export SETUP_SLACK_MARGIN     = 50
endif

export NUM_CORES           ?= 4

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Each corner's slack and pin spread per phase, the cell and flop counts and
# the unrouted nets are written to reports/.../6_figures.rpt for
# syn/pnr_report.py.
export POST_FINAL_REPORT_TCL = $(BVR_SYN_DIR)/pnr_figures.tcl

# The gate and fine-code pins of each phase are placed as one group.
export PRE_IO_PLACEMENT_TCL  = $(BVR_SYN_DIR)/pin_groups.tcl
