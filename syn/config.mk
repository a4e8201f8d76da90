# ============================================================================
# config.mk
# OpenROAD-flow-scripts settings for the load-store unit
# ============================================================================

GRF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     ?= grf_top
export DESIGN_NICKNAME ?= grf
export PLATFORM         = asap7

# ----------------------------------------------------------------------------
# Sources and constraints
# ----------------------------------------------------------------------------

# Source files of the shipped list of the block, in list order. The layout
# reads the netlist of synthesis, given as SYNTH_NETLIST_FILES.
GRF_LIST              ?= $(GRF_ROOT)/rtl/$(patsubst grf_%,%,$(DESIGN_NAME)).f
export VERILOG_FILES   = $(addprefix $(GRF_ROOT)/,$(filter-out +% -%,$(shell cat $(GRF_LIST))))
export VERILOG_INCLUDE_DIRS = $(GRF_ROOT)/rtl/include

# The top takes its own constraints. A unit laid out alone takes the budgets
# that syn/unit_budgets.py derives from them, given as GRF_SDC.
GRF_SDC               ?= $(GRF_ROOT)/syn/grf_top.sdc
export SDC_FILE        = $(GRF_SDC)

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

export NUM_CORES ?= $(shell nproc)

# ----------------------------------------------------------------------------
# Sign-off figures
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(GRF_ROOT)/syn/pnr_signoff.tcl
