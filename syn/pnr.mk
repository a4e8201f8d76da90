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
