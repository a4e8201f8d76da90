# ============================================================================
# config.mk
# OpenROAD-flow-scripts settings for the load-store unit
# ============================================================================

GRF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     ?= grf_top
export DESIGN_NICKNAME ?= top
export PLATFORM         = asap7

# ----------------------------------------------------------------------------
# Sources and constraints
# ----------------------------------------------------------------------------

# The layout reads the netlist of synthesis, given as SYNTH_NETLIST_FILES.
# The sources are listed for the flow's own checks.
export VERILOG_FILES        = $(addprefix $(GRF_ROOT)/,$(filter-out +% -%,$(shell cat $(GRF_ROOT)/rtl/grf_top.f)))
export VERILOG_INCLUDE_DIRS = $(GRF_ROOT)/rtl/include
export SDC_FILE             = $(GRF_ROOT)/syn/grf_top.sdc

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

GRF_MACROS             = fakeram_512x8 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(GRF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GRF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# ----------------------------------------------------------------------------
# Repair and routing
# ----------------------------------------------------------------------------

export SKIP_INCREMENTAL_REPAIR ?= 0

# Hold is repaired before detailed routing with a margin in ps, because the
# routed wires moved short paths at BC by a few ps against the estimate.
export HOLD_SLACK_MARGIN ?= 20

export NUM_CORES ?= $(shell nproc)

# ----------------------------------------------------------------------------
# Sign-off figures
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(GRF_ROOT)/syn/pnr_signoff.tcl
