# ============================================================================
# tools.mk
# Command lines of the simulator, synthesis, router and equivalence tools
# ============================================================================

# ----------------------------------------------------------------------------
# Executables
# ----------------------------------------------------------------------------

SIM_EXE ?= poppy
SYN_EXE ?= gatesyn
PNR_EXE ?= laypnr
EQ_EXE  ?= eqcheck

# Needed by lint, test and elab
TOOLS_CI := $(SIM_EXE) $(SYN_EXE)

TOOL_VERSIONS = $(foreach tool,$(TOOLS_CI),$(tool) --version;)

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# $(call sim_run,TOP,SOURCES,SEED)
# Compiles and runs in four states. The run exits 1 on $error, $fatal or a
# failed assertion. SEED also goes to the testbench as +seed.
SIM_FLAGS ?= --timescale 1ns/1ps
sim_run    = $(SIM_EXE) sim $(SIM_FLAGS) $(addprefix -I,$(INCLUDE_DIRS)) --top $(1) --seed $(3) \
             $(2) +seed=$(3)

# $(call sim_build,TOP,SOURCES)
# Compiles and elaborates without running; exits 1 on any error.
sim_build  = $(SIM_EXE) sim --lint-only $(SIM_FLAGS) $(addprefix -I,$(INCLUDE_DIRS)) --top $(1) $(2)

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------

# $(call syn_lint,TOP,LIST)
# Reads LIST as synthesis does (SYNTHESIS defined) and refuses latches,
# combinational loops, undriven and multiply driven nets. The macro and
# clock-gate cells are declared by their models and kept as black boxes.
SYN_LINT_FLAGS ?= --rules chip --no-latches
syn_lint        = $(SYN_EXE) lint --top $(1) $(SYN_LINT_FLAGS) $(addprefix -I ,$(INCLUDE_DIRS)) \
                  $(addprefix --ours ,$(MACRO_MODELS)) $(addprefix --blackbox ,$(MACRO_CELLS)) \
                  -f $(2)

# ----------------------------------------------------------------------------
# Synthesis, layout and equivalence
# ----------------------------------------------------------------------------

# The router takes OpenROAD's command line, so the stock flow runs on it.
FLOW_OPENROAD_EXE = $(shell command -v $(PNR_EXE))

# $(call syn_run,TOP,LIST,DIR)
# Synthesizes LIST at the corner of syn/synth.mk and writes the netlist, reports
# and summary.txt to DIR. Exits 1 on a latch, a lost or added clock gate, a
# barred cell, an unclocked register or a design with nothing timed.
SYN_THREADS ?= 4
syn_run      = $(SYN_EXE) tools/synth.tcl -top $(1) -list $(2) -out $(3) -sdc $(SYNTH_SDC) \
               -libs "$(SYNTH_LIBS)" -dont_use "$(SYNTH_DONT_USE)" -clock_gate $(SYNTH_CLOCK_GATE) \
               -reset $(SYNTH_RESET) -threads $(SYN_THREADS)

# $(call eq_run,JOB)
eq_run = $(EQ_EXE) --config $(1)
