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
#
# The compiled model is kept in SIM_CACHE, keyed by the sources and every
# option but the seed and plusargs, so that later runs of the same model skip
# the compile. SIM_THREADS caps the threads of a run and SIM_BUILD_THREADS
# those of its compile. The tool's default for both is every core, which
# costs more CPU time than it saves when many runs share the machine, and
# puts more threads on it than make has job slots.
SIM_FLAGS         ?= --timescale 1ns/1ps
SIM_CACHE         ?= $(BUILD)/sim-cache
SIM_THREADS       ?= 1
SIM_BUILD_THREADS ?= 1
sim_threads        = $(if $(SIM_THREADS),--threads $(SIM_THREADS)) \
                     $(if $(SIM_BUILD_THREADS),--build-threads $(SIM_BUILD_THREADS))
sim_options        = $(SIM_FLAGS) $(if $(SIM_CACHE),--cache $(SIM_CACHE)) $(sim_threads)
sim_run            = $(SIM_EXE) sim $(sim_options) $(addprefix -I,$(INCLUDE_DIRS)) --top $(1) --seed $(3) \
                     $(2) +seed=$(3)

# The simulator keeps nothing in a cache folder that does not exist
$(if $(SIM_CACHE),$(shell mkdir -p $(SIM_CACHE)))

# $(call sim_build,TOP,SOURCES)
# Compiles and elaborates without running; exits 1 on any error.
sim_build  = $(SIM_EXE) sim --lint-only $(SIM_FLAGS) $(sim_threads) $(addprefix -I,$(INCLUDE_DIRS)) --top $(1) $(2)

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

# Flow variable that has the virtual clocks of port delays follow the tree,
# so that ports are timed against neighbours with a tree like the block's
# own. The router's PNR_ALIGN_VIRTUAL_CLOCKS=1 in the environment was seen
# to have no effect under the flow, so a hook gives the command.
FLOW_FOLLOW_VIRTUAL_CLOCKS = POST_FLOORPLAN_TCL=$(abspath tools/pnr_follow_clocks.tcl)

# $(call syn_run,TOP,LIST,DIR[,STAGES])
# Synthesizes LIST at the corner of syn/synth.mk and writes the netlist, reports
# and summary.txt to DIR. Exits 1 on a latch, a lost or added clock gate, a
# barred cell, an unclocked register or a design with nothing timed. STAGES
# receives the inner stages that guide the equivalence checker.
SYN_THREADS ?= 4
syn_run      = $(SYN_EXE) tools/synth.tcl -top $(1) -list $(2) -out $(3) -sdc $(SYNTH_SDC) \
               -libs "$(SYNTH_LIBS)" -dont_use "$(SYNTH_DONT_USE)" -clock_gate $(SYNTH_CLOCK_GATE) \
               -reset $(SYNTH_RESET) -threads $(SYN_THREADS) $(if $(4),-stages $(4))

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------

# $(call eq_ref,TOP,LIST,FILE)
# Writes the RTL of LIST as one flat word-level module, the golden side of a
# job. The macros and the clock-gate cell stay cells of SYNTH_LIBS, and
# FILE.boxes lists their pins. FILE.findings names every x, undriven net and
# full_case the check has to know of.
eq_ref = $(SYN_EXE) ref --top $(1) $(addprefix --lib ,$(SYNTH_LIBS)) $(addprefix -I ,$(INCLUDE_DIRS)) \
         --findings $(3).findings -o $(3) -f $(2)

# $(call eq_job,DIR,TOP,NETLIST,STAGES[,CONTROLS])
# Writes DIR/job.yaml. The checker refuses inputs in its working folder and
# paths through links, so the reference, the netlist and the stages are
# copied to DIR/in and the job runs from the real path of DIR. The stages of
# synthesis guide the search. An x of the RTL binds the netlist unless the
# findings of the reference name an x, an undriven net or a case pragma, as
# the reference writer asks.
#
# CONTROLS=plain is for a block that holds the reset synchronizer, whose
# registers keep the complement of D in the ASAP7 Liberty state and drive
# clears, which the pulse rule cannot pair (README.rst, section 4). The rule
# is then turned off, and the netlist's clocks and clears must be plain.
EQ_WALL    ?= 3600
EQ_THREADS ?= 2
eq_comma := ,
eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_libs   = $(subst $(eq_space),$(eq_comma)$(eq_space),$(strip $(foreach lib,$(SYNTH_LIBS),'$(lib)')))
eq_job  = mkdir -p $(1)/in && cp $(3) $(1)/in/net.v && rm -rf $(1)/in/stages && cp -r $(4) $(1)/in/stages && \
          golden_x=free && \
          if grep -Eq '^(x|undriven|full_case|parallel_case)\b' $(1)/in/ref.v.findings; then golden_x=dont_care; fi && \
          printf '%s\n' \
            "input_paths:" \
            "  - ['in/ref.v', 'in/ref.v.boxes']" \
            "  - ['in/net.v', 'in/ref.v.boxes']" \
            "verilog_design1_top: '$(2)'" \
            "verilog_design2_top: '$(2)'" \
            "liberty_files: [$(eq_libs)]" \
            "mode: replace" \
            "golden_x: $$golden_x" \
            "coarse_cells: true" \
            "clock: ['clk']" \
            $(if $(filter plain,$(5)),"control_rule: off" "controls: plain") \
            "hints: ['in/stages']" \
            "budget_wall_s: $(EQ_WALL)" \
            "threads: $(EQ_THREADS)" \
            "report_json: report.json" \
            "log_file: eq.log" \
            > $(1)/job.yaml

# $(call eq_run,DIR[,WRAPPER])
# Runs the job of DIR under WRAPPER (timeout N, say). Exit 0 is a proof, 1 a
# difference, 2 no answer within the budget, 3 to 5 a refused input or a
# tool fault.
eq_run = cd $$(realpath $(1)) && $(2) $(EQ_EXE) --config job.yaml

# $(call eq_report,DIR)
# Prints the verdict, compared points, wall time and peak memory of the run
# of DIR. Fails on a missing or unread report, or one of a killed run.
eq_report = python3 -B tools/eq_report.py $(1)/report.json

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------

# $(call gate_run,TOP,SOURCES,SEED)
# As sim_run, with the timing of the cell models off. Registers start at x.
gate_run = $(SIM_EXE) sim $(SIM_FLAGS) -nospecify $(addprefix -I,$(INCLUDE_DIRS)) --top $(1) --seed $(3) \
           $(2) +seed=$(3)
