# ============================================================================
# synth.mk
# Block synthesis at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Corner and cells
# ----------------------------------------------------------------------------

SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  := $(SYNTH_PLATFORM)/lib/NLDM

# RVT cells at the slow corner, then the macros. The cell libraries give the
# time unit (ps), so they must come first.
SYNTH_CELL_GROUPS := AO INVBUF OA SEQ SIMPLE
SYNTH_MACROS      := fakeram_512x8 fakeram7_64x256
SYNTH_CELL_LIBS    = $(foreach group,$(SYNTH_CELL_GROUPS), \
                       $(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*))
SYNTH_LIBS         = $(strip $(SYNTH_CELL_LIBS) $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib))

# The platform's barred cells. The clock-gate cell is freed again for the
# instance in grf_clkgate alone, and synthesis must not add gates of its own.
SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_CLOCK_GATE := ICGx1_ASAP7_75t_R

# The top reads the port-budget table. A unit alone reads the budgets derived
# from it and from the connections of grf_top by syn/unit_budgets.py.
SYNTH_TOP_SDC  := syn/grf_top.sdc
SYNTH_UNIT_SDC := syn/units
SYNTH_SDC       = $(if $(filter top,$*),$(SYNTH_TOP_SDC),$(SYNTH_UNIT_SDC)/grf_$*.sdc)
SYNTH_RESET    := rst_n

# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------

# The whole design once its file list exists, else every unit on its own
SYNTH_UNITS ?= lq sq sb rrb dpipe mshr coh atom pf regs
SYNTH_LISTS ?= $(or $(wildcard rtl/grf_top.f),$(wildcard $(foreach unit,$(SYNTH_UNITS),rtl/$(unit).f)))
SYNTH_DIR   := $(BUILD)/synth
SYNTH_LIMIT ?= 1800

synth_name = $(patsubst grf_%,%,$(basename $(notdir $(1))))

# Headings that every summary must hold
SYNTH_SECTIONS := ^cells ^area ^worst\ slack ^worst\ negative\ slack ^layout\ estimate\ slack \
                  ^worst\ slack\ reg\ to\ reg ^part ^Worst\ paths\ of\ the\ block \
                  ^Worst\ paths\ of\ the\ block\ from\ registers

.PHONY: synth synth-budgets synth-budgets-check
synth: $(foreach list,$(SYNTH_LISTS),synth-$(call synth_name,$(list)))
	@if [ -z "$(SYNTH_LISTS)" ]; then echo "synth: no file list in rtl/"; exit 1; fi
	@printf '%-8s %8s %10s %10s %10s %10s %10s\n' block cells registers "area um2" "wns ps" "reg-reg" "estimate"
	@for name in $(foreach list,$(SYNTH_LISTS),$(call synth_name,$(list))); do \
	  awk -v name=$$name ' \
	    /^cells /                  { cells = $$2 } \
	    /^registers /              { registers = $$2 } \
	    /^area /                   { area = $$2 } \
	    /^worst negative slack /   { wns = $$4 } \
	    /^worst slack reg to reg / { internal = $$6 } \
	    /^layout estimate slack /  { estimate = $$4 } \
	    END { printf "%-8s %8s %10s %10s %10s %10s %10s\n", name, cells, registers, area, wns, internal, estimate }' \
	    $(SYNTH_DIR)/$$name/summary.txt; \
	done

synth-%:
	@list=$(or $(wildcard rtl/$*.f),$(wildcard rtl/grf_$*.f)); \
	if [ -z "$$list" ]; then echo "synth: no file list for $*"; exit 1; fi; \
	if [ ! -f $(SYNTH_SDC) ]; then echo "synth: no constraints $(SYNTH_SDC)"; exit 1; fi; \
	if [ $(words $(SYNTH_CELL_LIBS)) -ne $(words $(SYNTH_CELL_GROUPS)) ]; then \
	  echo "synth: cell libraries of $(SYNTH_CELL_GROUPS) not all found in $(SYNTH_LIB_DIR)"; exit 1; \
	fi; \
	dir=$(SYNTH_DIR)/$*; \
	rm -rf $$dir; mkdir -p $$dir; \
	echo "synth: $$list grf_$*"; \
	if ! timeout $(SYNTH_LIMIT) $(call syn_run,grf_$*,$$list,$$dir) > $$dir/summary.log 2> $$dir/synth.log; then \
	  tail -n 30 $$dir/synth.log; echo "synth: grf_$* failed"; exit 1; \
	fi; \
	cat $$dir/summary.txt; \
	for section in $(SYNTH_SECTIONS); do \
	  grep -q "$$section" $$dir/summary.txt || { echo "synth: grf_$* summary lacks $$section"; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Unit budgets
# ----------------------------------------------------------------------------

# Rewrites syn/units from the SDC of the top and the connections of grf_top
synth-budgets:
	python3 syn/unit_budgets.py --out $(SYNTH_UNIT_SDC)

# Fails where syn/units no longer matches the SDC or the connections
synth-budgets-check:
	python3 syn/unit_budgets.py --out $(SYNTH_UNIT_SDC) --check
