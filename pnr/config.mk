# =============================================================================
# config.mk : OpenROAD flow settings of one unit on ASAP7
# =============================================================================
# pnr/run.sh sets ARN_TREE, ARN_UNIT, ARN_BUILD and ARN_PARAMS.

export PLATFORM            = asap7
export DESIGN_NAME         = $(ARN_UNIT)
export DESIGN_NICKNAME     = $(ARN_UNIT)
export FLOW_VARIANT        = $(ARN_BUILD)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
export VERILOG_FILES       = $(shell $(ARN_TREE)/pnr/flist.sh $(ARN_TREE)/rtl/arn_switch.f)
export VERILOG_DEFINES     = -DARN_ASAP7 $(foreach define,$(ARN_DEFINES),-D$(define))
export VERILOG_TOP_PARAMS  = $(ARN_PARAMS)
export SDC_FILE            = $(ARN_TREE)/pnr/constraints.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL ?= 0
export ADDER_MAP_FILE      =

# -----------------------------------------------------------------------------
# RAM macros of the wrappers
# -----------------------------------------------------------------------------
ARN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
             fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS     = $(foreach macro,$(ARN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(ARN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0
export SKIP_LAST_GASP      = 1

# per-corner slack for pnr/report.py
export POST_FINAL_REPORT_TCL = $(ARN_TREE)/pnr/corners.tcl
