# ============================================================================
# pnr.mk
# Layout of the block and equivalence of the routed netlist
# ============================================================================

# ----------------------------------------------------------------------------
# Blocks and settings
# ----------------------------------------------------------------------------

# The whole grf_top is laid out, with its own SDC. make eq checks each block
# of PNR_UNITS.
PNR_UNITS  ?= top
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := $(abspath syn/config.mk)
PNR_LIMIT  ?= 7200
EQ_LIMIT   ?= 3900

# Further variables for the flow, such as PLACE_DENSITY=0.6
PNR_FLOW_ARGS ?=

pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base

PNR_FIGURES = python3 syn/pnr_figures.py --dir $(PNR_DIR)

.PHONY: pnr pnr-top eq pnr-check

pnr-check:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not hold the flow"; exit 1; fi
	@if [ -z "$(FLOW_OPENROAD_EXE)" ]; then echo "pnr: router $(PNR_EXE) not found"; exit 1; fi
	@command -v $(SYN_EXE) > /dev/null || { echo "pnr: synthesis $(SYN_EXE) not found"; exit 1; }

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

pnr: pnr-top

# Synthesis keeps its stages for the equivalence check. The flow then runs
# from the netlist in a folder of its own, with the log kept whole. The
# target fails on a failed flow, a missing report or a missed criterion.
pnr-top: pnr-check
	@dir=$(PNR_DIR)/top; \
	rm -rf $$dir; mkdir -p $$dir/synth; \
	echo "pnr: synthesis of grf_top"; \
	if ! timeout $(SYNTH_LIMIT) $(call syn_run,grf_top,$(SYNTH_LIST),$$dir/synth,$$dir/synth/stages) \
	    > $$dir/synth/summary.log 2> $$dir/synth/synth.log; then \
	  tail -n 30 $$dir/synth/synth.log; echo "pnr: synthesis of grf_top failed"; exit 1; \
	fi; \
	echo "pnr: layout of grf_top ($$(grep '^cells' $$dir/synth/summary.txt | awk '{print $$2}') cells)"; \
	start=$$SECONDS; \
	if ! MAKEFLAGS= timeout $(PNR_LIMIT) $(MAKE) -C $$dir -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=grf_top DESIGN_NICKNAME=top \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/top/synth/grf_top.v) \
	    OPENROAD_EXE=$(FLOW_OPENROAD_EXE) \
	    $(FLOW_FOLLOW_VIRTUAL_CLOCKS) $(PNR_FLOW_ARGS) \
	    > $$dir/flow.log 2>&1; then \
	  tail -n 30 $$dir/flow.log; echo "pnr: flow of grf_top failed after $$((SECONDS - start)) s"; exit 1; \
	fi; \
	echo "pnr: grf_top routed in $$((SECONDS - start)) s"; \
	$(PNR_FIGURES) --blocks top

# ----------------------------------------------------------------------------
# Equivalence of the routed netlists
# ----------------------------------------------------------------------------

# Each routed netlist is proved equal to the RTL of its unit. Any exit but 0
# (a difference, no answer, a refused input or a time-out) is a failure.
eq: pnr-check
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory eq-$$unit || failed="$$failed $$unit"; \
	done; \
	$(PNR_FIGURES) --equivalence --blocks $(PNR_UNITS) || failed="$$failed figures"; \
	if [ -n "$$failed" ]; then echo "pnr: equivalence failed$$failed"; exit 1; fi

eq-%:
	@dir=$(PNR_DIR)/$*; eq=$(PNR_DIR)/$*/eq; list=$(or $(wildcard rtl/$*.f),$(wildcard rtl/grf_$*.f)); \
	netlist=$(call pnr_results,$*)/6_final.v; \
	if [ ! -f $$netlist ]; then echo "eq: no routed netlist of grf_$*, run make pnr-$*"; exit 1; fi; \
	if [ ! -d $$dir/synth/stages ]; then echo "eq: no synthesis stages of grf_$*"; exit 1; fi; \
	rm -rf $$eq; mkdir -p $$eq/in; \
	if ! $(call eq_ref,grf_$*,$$list,$$eq/in/ref.v) > $$eq/ref.log 2>&1; then \
	  tail -n 20 $$eq/ref.log; echo "eq: reference of grf_$* failed"; echo 5 > $$eq/status; exit 1; \
	fi; \
	$(call eq_job,$$eq,grf_$*,$$netlist,$$dir/synth/stages); \
	echo "eq: grf_$*"; \
	start=$$SECONDS; status=0; \
	( $(call eq_run,$$eq,timeout $(EQ_LIMIT)) ) > $$eq/run.log 2>&1 || status=$$?; \
	echo $$status > $$eq/status; \
	tail -n 5 $$eq/run.log; \
	echo "eq: grf_$* exit $$status after $$((SECONDS - start)) s"; \
	exit $$status
