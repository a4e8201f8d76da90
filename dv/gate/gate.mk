# ============================================================================
# gate.mk
# Gate-level runs of the synthesized grf_top
# ============================================================================

# ----------------------------------------------------------------------------
# Netlist, cell models and testbench
# ----------------------------------------------------------------------------

GATE_DIR      := $(BUILD)/gate
GATE_NETLIST  ?= $(SYNTH_DIR)/top/grf_top.v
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

.PHONY: gate gate-netlist gate-reset gate-directed

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

# Both runs are made, and the target fails if either fails
gate: gate-netlist
	@failed=""; \
	$(MAKE) --no-print-directory gate-reset || failed="$$failed gate-reset"; \
	$(MAKE) --no-print-directory gate-directed || failed="$$failed gate-directed"; \
	if [ -n "$$failed" ]; then echo "gate: failed$$failed"; exit 1; fi; \
	echo "gate: passed gate-reset gate-directed"

# The netlist of make synth-top, synthesized first if it is missing
gate-netlist:
	@if [ -z "$(FLOW_HOME)" ] || [ $(words $(GATE_CELLS)) -lt 2 ]; then \
	  echo "gate: no ASAP7 cell models in $(GATE_CELL_DIR)"; exit 1; fi
	@if [ ! -f $(GATE_NETLIST) ]; then $(MAKE) --no-print-directory synth-top; fi
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }

$(GATE_PROBE_PKGS): dv/tb/tb_rrb_probe.sv dv/tb/tb_fig_probe.sv
	@mkdir -p $(GATE_DIR)
	sed -n '/^package /,/^endpackage/p' $^ > $@

# Every register starts unknown, and rst_n is low from time 0
gate-reset: gate-netlist
	@mkdir -p $(GATE_DIR)
	timeout $(GATE_LIMIT) $(call gate_run,tb_gate_reset,$(GATE_SOURCES) dv/tb/tb_grf_if.sv \
	  dv/gate/tb_gate_reset.sv,1) 2>&1 | tee $(GATE_DIR)/reset.log
	@grep -q '^gate: reset from x passed' $(GATE_DIR)/reset.log || { echo "gate: reset run failed"; exit 1; }

# test-top-directed with the netlist in place of the RTL
gate-directed: gate-netlist $(GATE_PROBE_PKGS)
	@mkdir -p $(GATE_DIR)
	timeout $(GATE_LIMIT) $(call gate_run,tb_grf_top,$(GATE_SOURCES) $(GATE_TB),36) +test=directed +mode=tso \
	  +trace=$(GATE_DIR)/directed.trace 2>&1 | tee $(GATE_DIR)/directed.log
	$(TB_REF) check $(GATE_DIR)/directed.trace --model tso
