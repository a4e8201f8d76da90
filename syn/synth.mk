# ============================================================================
# synth.mk
# Synthesis of the block at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Corner and cells
# ----------------------------------------------------------------------------

SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  := $(SYNTH_PLATFORM)/lib/NLDM

# RVT cells at the slow corner, then the macros. The cell libraries give the
# time unit (ps), so they must come first.
SYNTH_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
SYNTH_MACROS      := fakeram_512x8 fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64
SYNTH_CELL_LIBS    = $(foreach group,$(SYNTH_CELL_GROUPS), \
                       $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_LIBS         = $(strip $(SYNTH_CELL_LIBS) $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib))

# The platform's barred cells. The clock-gate cell is freed again for the
# instance in grf_clkgate alone, and synthesis must not add gates of its own.
SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_CLOCK_GATE := ICGx1_ASAP7_75t_R

SYNTH_SDC   ?= syn/grf_top.sdc
SYNTH_RESET := rst_n
SYNTH_LIST  := rtl/grf_top.f
SYNTH_DIR   := $(BUILD)/synth
SYNTH_LIMIT ?= 1800

# Headings that every summary must hold
SYNTH_SECTIONS := ^cells ^area ^worst\ slack ^worst\ negative\ slack ^layout\ estimate\ slack \
                  ^worst\ slack\ reg\ to\ reg ^part ^Worst\ paths\ of\ the\ block \
                  ^Worst\ paths\ of\ the\ block\ from\ registers

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The same RTL and settings give the same netlist and figures on every run,
# at any thread count.
.PHONY: synth synth-top synth-l2
synth: synth-top

synth-top:
	@if [ ! -f $(SYNTH_SDC) ]; then echo "synth: no constraints $(SYNTH_SDC)"; exit 1; fi
	@if [ $(words $(SYNTH_CELL_LIBS)) -ne $(words $(SYNTH_CELL_GROUPS)) ]; then \
	  echo "synth: cell libraries of $(SYNTH_CELL_GROUPS) not all found in $(SYNTH_LIB_DIR)"; exit 1; \
	fi
	@dir=$(SYNTH_DIR)/top; \
	rm -rf $$dir; mkdir -p $$dir; \
	echo "synth: $(SYNTH_LIST) grf_top"; \
	if ! timeout $(SYNTH_LIMIT) $(call syn_run,grf_top,$(SYNTH_LIST),$$dir) > $$dir/summary.log 2> $$dir/synth.log; then \
	  tail -n 30 $$dir/synth.log; echo "synth: grf_top failed"; exit 1; \
	fi; \
	cat $$dir/summary.txt; \
	for section in $(SYNTH_SECTIONS); do \
	  grep -q "$$section" $$dir/summary.txt || { echo "synth: grf_top summary lacks $$section"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Private L2
# ----------------------------------------------------------------------------

# make synth-l2 synthesizes grf_l2_top into BUILD/synth/l2, with the same
# corner, cells and summary checks as the load-store unit.
SYNTH_L2_SDC  ?= syn/grf_l2_top.sdc
SYNTH_L2_LIST := rtl/l2.f

synth-l2: SYNTH_SDC = $(SYNTH_L2_SDC)
synth-l2:
	@if [ ! -f $(SYNTH_SDC) ]; then echo "synth: no constraints $(SYNTH_SDC)"; exit 1; fi
	@if [ $(words $(SYNTH_CELL_LIBS)) -ne $(words $(SYNTH_CELL_GROUPS)) ]; then \
	  echo "synth: cell libraries of $(SYNTH_CELL_GROUPS) not all found in $(SYNTH_LIB_DIR)"; exit 1; \
	fi
	@dir=$(SYNTH_DIR)/l2; \
	rm -rf $$dir; mkdir -p $$dir; \
	echo "synth: $(SYNTH_L2_LIST) grf_l2_top"; \
	if ! timeout $(SYNTH_LIMIT) $(call syn_run,grf_l2_top,$(SYNTH_L2_LIST),$$dir) > $$dir/summary.log \
	     2> $$dir/synth.log; then \
	  tail -n 30 $$dir/synth.log; echo "synth: grf_l2_top failed"; exit 1; \
	fi; \
	cat $$dir/summary.txt; \
	for section in $(SYNTH_SECTIONS); do \
	  grep -q "$$section" $$dir/summary.txt || { echo "synth: grf_l2_top summary lacks $$section"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Units alone
# ----------------------------------------------------------------------------

# make synth-unit-TOP synthesizes one unit of SYNTH_UNIT_LIST into
# BUILD/syn/TOP, with the unit constraints.
SYNTH_UNIT_LIST ?= rtl/l2.f
SYNTH_UNIT_SDC  ?= syn/grf_l2_unit.sdc

synth-unit-%: SYNTH_SDC = $(SYNTH_UNIT_SDC)
synth-unit-%:
	@dir=$(BUILD)/syn/$*; \
	rm -rf $$dir; mkdir -p $$dir; \
	echo "synth: $(SYNTH_UNIT_LIST) $*"; \
	if ! timeout $(SYNTH_LIMIT) $(call syn_run,$*,$(SYNTH_UNIT_LIST),$$dir) > $$dir/summary.log \
	     2> $$dir/synth.log; then \
	  tail -n 30 $$dir/synth.log; echo "synth: $* failed"; exit 1; \
	fi; \
	cat $$dir/summary.txt
