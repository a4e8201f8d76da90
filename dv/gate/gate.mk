# ============================================================================
# gate.mk
# Gate-level runs of the grf_top netlist
# ============================================================================

# ----------------------------------------------------------------------------
# Netlist, cell models and testbench
# ----------------------------------------------------------------------------

# GATE_FROM=layout runs the routed netlist of make pnr-top, and
# GATE_FROM=synth the netlist of make synth-top. GATE_NETLIST may name any
# other netlist of grf_top.
GATE_FROM     ?= layout
GATE_DIR      := $(BUILD)/gate
GATE_LAYOUT   := $(PNR_DIR)/top/results/asap7/top/base/6_final.v
GATE_SYNTH    := $(SYNTH_DIR)/top/grf_top.v
GATE_NETLIST  ?= $(if $(filter synth,$(GATE_FROM)),$(GATE_SYNTH),$(GATE_LAYOUT))
GATE_LIMIT    ?= 7200
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS     = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(wildcard $(GATE_CELL_DIR)/empty.v)

# The kit models the clock-gate cell, so the RTL model of it is left out
GATE_MODELS = $(GATE_CELLS) $(filter-out %/$(SYNTH_CLOCK_GATE).v,$(MACRO_MODELS))

# The probes bind into units that a flat netlist no longer has, so only
# their packages are compiled, and their views stay empty.
GATE_PROBE_PKGS := $(GATE_DIR)/tb_probe_pkgs.sv
GATE_TB          = +incdir+dv/tb $(GATE_PROBE_PKGS) dv/tb/tb_grf_if.sv dv/tb/tb_grf_pkg.sv \
                   dv/tb/tb_grf_port_check.sv dv/tb/tb_grf_top.sv

GATE_SOURCES = $(GATE_MODELS) $(GATE_NETLIST)

GATE_RESET_LOG ?= $(GATE_DIR)/reset.log

.PHONY: gate gate-netlist gate-reset gate-directed gate-reset-bug

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

# Both runs are made, and the target fails if either fails
gate: gate-netlist
	@failed=""; \
	$(MAKE) --no-print-directory gate-reset || failed="$$failed gate-reset"; \
	$(MAKE) --no-print-directory gate-directed || failed="$$failed gate-directed"; \
	if [ -n "$$failed" ]; then echo "gate: failed$$failed on $(GATE_NETLIST)"; exit 1; fi; \
	echo "gate: passed gate-reset gate-directed on $(GATE_NETLIST)"

# The netlist of make synth-top is made when it is missing. A routed
# netlist must come from make pnr-top.
gate-netlist:
	@if [ -z "$(FLOW_HOME)" ] || [ $(words $(GATE_CELLS)) -lt 2 ]; then \
	  echo "gate: no ASAP7 cell models in $(GATE_CELL_DIR)"; exit 1; fi
	@case "$(GATE_FROM)" in synth|layout) ;; \
	  *) echo "gate: GATE_FROM is synth or layout, not $(GATE_FROM)"; exit 1;; esac
	@if [ ! -f $(GATE_NETLIST) ] && [ "$(GATE_NETLIST)" = "$(GATE_SYNTH)" ]; then \
	  $(MAKE) --no-print-directory synth-top; fi
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@echo "gate: netlist $(GATE_NETLIST)"

$(GATE_PROBE_PKGS): dv/tb/tb_rrb_probe.sv dv/tb/tb_fig_probe.sv
	@mkdir -p $(GATE_DIR)
	sed -n '/^package /,/^endpackage/p' $^ > $@

# Every register starts unknown, and rst_n is low from time 0
gate-reset: gate-netlist
	@mkdir -p $(dir $(GATE_RESET_LOG))
	timeout $(GATE_LIMIT) $(call gate_run,tb_gate_reset,$(GATE_SOURCES) +incdir+dv/tb dv/tb/tb_grf_if.sv \
	  dv/gate/tb_gate_reset.sv,1) 2>&1 | tee $(GATE_RESET_LOG)
	@grep -q '^gate: reset from x passed' $(GATE_RESET_LOG) || { echo "gate: reset run failed"; exit 1; }

# test-top-directed with the netlist in place of the RTL
gate-directed: gate-netlist $(GATE_PROBE_PKGS)
	@mkdir -p $(GATE_DIR)
	timeout $(GATE_LIMIT) $(call gate_run,tb_grf_top,$(GATE_SOURCES) $(GATE_TB),36) +test=directed +mode=tso \
	  +trace=$(GATE_DIR)/directed.trace 2>&1 | tee $(GATE_DIR)/directed.log
	$(TB_REF) check $(GATE_DIR)/directed.trace --model tso

# ----------------------------------------------------------------------------
# Planted reset bug
# ----------------------------------------------------------------------------

# A deliberate test bug, applied to a copy of rtl/ under GATE_BUG_DIR and
# never to the shipped RTL: the reset of the load-queue tail pointer, whose
# register holds its value while the core allocates nothing, is removed.
#
#   File                    Line removed from the reset branch
#   rtl/lq/grf_lq_alloc.v   tail_q      <= {IDX_W{1'b0}};
#
# The copy is synthesized as make synth-top does, and its reset run must
# fail on an unknown control output after release and on nothing else.
# The target fails when the run passes, when the copy does not build or
# when the run fails for another reason.
GATE_BUG_DIR  := $(GATE_DIR)/reset-bug
GATE_BUG_FILE := rtl/lq/grf_lq_alloc.v
GATE_BUG_LINE := tail_q      <= {IDX_W{1'b0}};

gate-reset-bug: SYNTH_SDC := $(or $(SYNTH_TOP_SDC),$(SYNTH_SDC))
gate-reset-bug:
	@rm -rf $(GATE_BUG_DIR); mkdir -p $(GATE_BUG_DIR)/synth
	@cp -r rtl $(GATE_BUG_DIR)/rtl
	@count=$$(GATE_BUG_LINE="$(GATE_BUG_LINE)" awk '{ sub(/^[ \t]+/, "") } \
	  $$0 == ENVIRON["GATE_BUG_LINE"] { n++ } END { print n + 0 }' $(GATE_BUG_FILE)); \
	if [ "$$count" -ne 1 ]; then \
	  echo "gate: the planted line occurs $$count times in $(GATE_BUG_FILE), not once"; exit 1; fi
	@GATE_BUG_LINE="$(GATE_BUG_LINE)" awk '{ text = $$0; sub(/^[ \t]+/, "", text) } \
	  text != ENVIRON["GATE_BUG_LINE"] { print }' $(GATE_BUG_FILE) > $(GATE_BUG_DIR)/$(GATE_BUG_FILE)
	@if diff -q $(GATE_BUG_FILE) $(GATE_BUG_DIR)/$(GATE_BUG_FILE) > /dev/null; then \
	  echo "gate: the planted bug left $(GATE_BUG_FILE) unchanged"; exit 1; fi
	@sed -e 's#^+incdir+rtl/#+incdir+$(GATE_BUG_DIR)/rtl/#' -e 's#^rtl/#$(GATE_BUG_DIR)/rtl/#' rtl/grf_top.f \
	  > $(GATE_BUG_DIR)/grf_top.f
	@echo "gate: synthesis of the copy with the planted reset bug"
	@if ! timeout $(SYNTH_LIMIT) $(call syn_run,grf_top,$(GATE_BUG_DIR)/grf_top.f,$(GATE_BUG_DIR)/synth) \
	    > $(GATE_BUG_DIR)/synth/summary.log 2> $(GATE_BUG_DIR)/synth/synth.log; then \
	  tail -n 30 $(GATE_BUG_DIR)/synth/synth.log; echo "gate: synthesis of the copy failed"; exit 1; fi
	@status=0; \
	$(MAKE) --no-print-directory gate-reset GATE_NETLIST=$(GATE_BUG_DIR)/synth/grf_top.v \
	  GATE_RESET_LOG=$(GATE_BUG_DIR)/reset.log > $(GATE_BUG_DIR)/make.log 2>&1 || status=$$?; \
	log=$(GATE_BUG_DIR)/reset.log; \
	if [ $$status -eq 0 ]; then echo "gate: the reset run passed with the planted bug"; exit 1; fi; \
	if ! grep -q '^gate: reset from x FAILED' $$log; then \
	  tail -n 20 $(GATE_BUG_DIR)/make.log; echo "gate: the reset run did not reach its end"; exit 1; fi; \
	unknown=$$(grep -c 'gate: cycle [0-9]* after release: unknown control output' $$log || true); \
	other=$$(grep 'gate: ' $$log | grep -Ev 'unknown control output|reset from x FAILED' | grep -c . || true); \
	if [ "$$unknown" -eq 0 ] || [ "$$other" -ne 0 ]; then \
	  grep 'gate: ' $$log | head -n 5; echo "gate: the reset run failed for another reason"; exit 1; fi; \
	grep -m 1 'unknown control output' $$log; \
	echo "gate: planted reset bug caught, $$unknown cycles with an unknown control output"
