# ============================================================================
# pnr.mk
# Unit layouts and equivalence of the routed netlists
# ============================================================================

# ----------------------------------------------------------------------------
# Blocks and settings
# ----------------------------------------------------------------------------

# The whole top is about 300,000 cells, so each unit is laid out as its own
# top under the budgets that syn/unit_budgets.py derives from the SDC of the
# top. make pnr-top lays out the whole block with that SDC.
PNR_UNITS  ?= lq sq sb rrb dpipe mshr coh atom pf regs
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := $(abspath syn/config.mk)
PNR_CORES  ?= 3
PNR_LIMIT  ?= 7200
EQ_LIMIT   ?= 3900

# Further variables for the flow, such as SKIP_INCREMENTAL_REPAIR=0
PNR_FLOW_ARGS ?=

# The budgets time the ports against clk, whose ports see no tree, so every
# input to a register misses hold by the latency of the tree. With a clock
# name here, the port delays of the block's SDC copy move to a virtual clock
# of that name, which the router aligns with the tree at every step, as if
# the neighbours had a tree like this one.
PNR_PORT_CLOCK ?=

pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
pnr_sdc     = $(PNR_DIR)/sdc/grf_$(1).sdc

PNR_FIGURES = python3 syn/pnr_figures.py --dir $(PNR_DIR)

# Synthesis inside these targets reads the constraints written below
pnr-%: SYNTH_SDC = $(call pnr_sdc,$*)

.PHONY: pnr eq pnr-check

pnr-check:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "pnr: FLOW_HOME does not hold the flow"; exit 1; fi
	@if [ -z "$(FLOW_OPENROAD_EXE)" ]; then echo "pnr: router $(PNR_EXE) not found"; exit 1; fi
	@command -v $(SYN_EXE) > /dev/null || { echo "pnr: synthesis $(SYN_EXE) not found"; exit 1; }

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# Every unit is laid out even when one fails, and the figures are printed
# for all of them. The target fails on any failed flow, missing report or
# missed criterion.
pnr: pnr-check
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	$(PNR_FIGURES) --blocks $(PNR_UNITS) || failed="$$failed figures"; \
	if [ -n "$$failed" ]; then echo "pnr: failed$$failed"; exit 1; fi

# Synthesis keeps its stages for the equivalence check. The flow then runs
# from the netlist in a folder of its own, with the log kept whole.
pnr-%: pnr-check
	@dir=$(PNR_DIR)/$*; list=$(or $(wildcard rtl/$*.f),$(wildcard rtl/grf_$*.f)); \
	if [ -z "$$list" ]; then echo "pnr: no file list for $*"; exit 1; fi; \
	mkdir -p $(PNR_DIR)/sdc; \
	if [ "$*" = top ]; then \
	  cp $(SYNTH_TOP_SDC) $(call pnr_sdc,$*); \
	else \
	  python3 syn/unit_budgets.py --out $(PNR_DIR)/sdc --units $* || exit 1; \
	fi; \
	if [ -n "$(PNR_PORT_CLOCK)" ]; then \
	  sed -i -e '/^ *set_\(input\|output\)_delay /s/-clock clk /-clock $(PNR_PORT_CLOCK) /' \
	    -e '/^set_clock_uncertainty .*\[get_clocks clk\]/a create_clock -name $(PNR_PORT_CLOCK) -period $$clk_period\nset_clock_uncertainty $$clk_uncertainty [get_clocks $(PNR_PORT_CLOCK)]' \
	    $(call pnr_sdc,$*); \
	  grep -q -- '-clock $(PNR_PORT_CLOCK) ' $(call pnr_sdc,$*) || { echo "pnr: no port delay moved to $(PNR_PORT_CLOCK)"; exit 1; }; \
	fi; \
	rm -rf $$dir; mkdir -p $$dir/synth; \
	echo "pnr: synthesis of grf_$*"; \
	if ! timeout $(SYNTH_LIMIT) $(call syn_run,grf_$*,$$list,$$dir/synth,$$dir/synth/stages) \
	    > $$dir/synth/summary.log 2> $$dir/synth/synth.log; then \
	  tail -n 30 $$dir/synth/synth.log; echo "pnr: synthesis of grf_$* failed"; exit 1; \
	fi; \
	echo "pnr: layout of grf_$* ($$(grep '^cells' $$dir/synth/summary.txt | awk '{print $$2}') cells)"; \
	start=$$SECONDS; \
	if ! MAKEFLAGS= timeout $(PNR_LIMIT) $(MAKE) -C $$dir -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=grf_$* DESIGN_NICKNAME=$* \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth/grf_$*.v) \
	    GRF_SDC=$(abspath $(call pnr_sdc,$*)) OPENROAD_EXE=$(FLOW_OPENROAD_EXE) \
	    NUM_CORES=$(PNR_CORES) $(if $(PNR_PORT_CLOCK),$(FLOW_FOLLOW_VIRTUAL_CLOCKS)) $(PNR_FLOW_ARGS) \
	    > $$dir/flow.log 2>&1; then \
	  tail -n 30 $$dir/flow.log; echo "pnr: flow of grf_$* failed after $$((SECONDS - start)) s"; exit 1; \
	fi; \
	echo "pnr: grf_$* routed in $$((SECONDS - start)) s"; \
	$(PNR_FIGURES) --blocks $*

# ----------------------------------------------------------------------------
# Equivalence of the routed netlists
# ----------------------------------------------------------------------------

# make eq proves the routed netlist of the whole top (make pnr-top) equal to
# the RTL in one run. A netlist routed in another build is named by
# EQ_NETLIST, the stages of its synthesis by EQ_STAGES and the commit of its
# RTL by EQ_COMMIT. They are copied into the job folder $(EQ_DIR)/EQ_RUN
# before the run. Any exit but 0 (a difference, no answer, a refused input or
# a time-out) is a failure.
EQ_DIR     := $(BUILD)/eq
EQ_NETLIST ?=
EQ_STAGES  ?=
EQ_COMMIT  ?=
EQ_RUN     ?=

# The whole top holds the reset synchronizer, whose registers drive clears,
# so its job holds the controls of the netlist to plain ones (tools.mk).
EQ_CONTROLS_top := plain

eq: pnr-check
	@$(MAKE) --no-print-directory eq-top

# The golden side is the work tree, or the RTL of EQ_COMMIT taken from git.
# result.txt names the netlist, the RTL, the exit code and the figures of
# the run.
eq-%: pnr-check
	@eq=$(EQ_DIR)/$(or $(EQ_RUN),$*); \
	netlist=$(or $(EQ_NETLIST),$(call pnr_results,$*)/6_final.v); \
	stages=$(or $(EQ_STAGES),$(PNR_DIR)/$*/synth/stages); \
	if [ ! -f $$netlist ]; then echo "eq: no routed netlist $$netlist, run make pnr-$*"; exit 1; fi; \
	if [ ! -d $$stages ]; then echo "eq: no synthesis stages $$stages"; exit 1; fi; \
	rm -rf $$eq; mkdir -p $$eq/in $$eq/src; \
	if [ -n "$(EQ_COMMIT)" ]; then \
	  commit=$$(git rev-parse --verify "$(EQ_COMMIT)^{commit}") || { echo "eq: no commit $(EQ_COMMIT)"; exit 1; }; \
	  git archive $$commit rtl | tar -x -C $$eq/src || { echo "eq: RTL of $$commit not read"; exit 1; }; \
	  source=$$eq/src; rtl=$$commit; \
	else \
	  source=.; rtl=$$(git rev-parse HEAD); \
	  if [ -n "$$(git status --porcelain -- rtl)" ]; then rtl="$$rtl with changes in rtl/"; fi; \
	fi; \
	list=""; \
	for candidate in rtl/grf_$*.f rtl/$*.f; do if [ -f $$source/$$candidate ]; then list=$$candidate; fi; done; \
	if [ -z "$$list" ]; then echo "eq: no file list for $*"; exit 1; fi; \
	reference=$$(realpath $$eq)/in/ref.v; \
	if ! ( cd $$source && $(call eq_ref,grf_$*,$$list,$$reference) ) > $$eq/ref.log 2>&1; then \
	  tail -n 20 $$eq/ref.log; echo "eq: reference of grf_$* failed"; echo 5 > $$eq/status; exit 1; \
	fi; \
	$(call eq_job,$$eq,grf_$*,$$netlist,$$stages,$(EQ_CONTROLS_$*)); \
	echo "eq: grf_$* from $$netlist against the RTL of $$rtl"; \
	start=$$SECONDS; status=0; \
	timer=$$(type -P time || true); \
	wrapper="$${timer:+$$timer -f %M -o $$(realpath $$eq)/peak_kb} timeout $(EQ_LIMIT)"; \
	( $(call eq_run,$$eq,$$wrapper) ) > $$eq/run.log 2>&1 || status=$$?; \
	seconds=$$((SECONDS - start)); \
	echo $$status > $$eq/status; \
	tail -n 5 $$eq/run.log; \
	{ echo "netlist      $$netlist"; \
	  echo "sha256       $$(sha256sum < $$eq/in/net.v | cut -c 1-16)"; \
	  echo "rtl          $$rtl"; \
	  echo "exit         $$status"; \
	  echo "run time     $$seconds s"; \
	  if [ -s $$eq/peak_kb ]; then echo "largest RSS  $$(tail -n 1 $$eq/peak_kb | awk '{ printf "%.1f GB", $$1 / 1048576 }')"; fi; \
	  $(call eq_report,$$eq); } > $$eq/result.txt || { [ $$status -ne 0 ] || status=1; }; \
	cat $$eq/result.txt; \
	echo "eq: grf_$* exit $$status after $$seconds s"; \
	exit $$status
