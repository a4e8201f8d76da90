# ============================================================================
# Makefile
# Lint, test, elaboration and protocol model targets
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build

INCLUDE_DIRS := rtl/include
MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))
MACRO_CELLS  := $(filter-out grf_%,$(basename $(notdir $(MACRO_MODELS))))

include tools/tools.mk

.PHONY: all lint elab test model check-tools clean
all: lint test elab

# ----------------------------------------------------------------------------
# Shipped file lists
# ----------------------------------------------------------------------------

# rtl/NAME.f has the top grf_NAME unless TOPS_NAME lists others
LINT_LISTS ?= $(wildcard rtl/*.f)
ELAB_LISTS ?= $(LINT_LISTS)

TOPS_common  := grf_ram_sp grf_clkgate grf_reset_sync
TOPS_grf_top := grf_top

list_tops = $(or $(TOPS_$(basename $(notdir $(1)))),grf_$(basename $(notdir $(1))))

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

LINT_WAIVERS   := rtl/lint_waivers.vlt
VERILATOR_LINT := verilator --lint-only --quiet -Wall $(addprefix -I,$(INCLUDE_DIRS)) $(LINT_WAIVERS) \
                  $(addprefix -v ,$(MACRO_MODELS))
SLANG_LINT     := slang -Wextra -Werror --quiet $(addprefix -I ,$(INCLUDE_DIRS)) \
                  $(addprefix -v ,$(MACRO_MODELS))

lint: $(patsubst rtl/%.f,lint-%,$(LINT_LISTS))
	@if [ -z "$(LINT_LISTS)" ]; then echo "lint: no file list in rtl/"; exit 1; fi
	@echo "lint: passed $(LINT_LISTS)"

lint-%: rtl/%.f $(LINT_WAIVERS)
	@status=0; \
	for top in $(call list_tops,$<); do \
	  echo "lint: verilator $< $$top"; \
	  $(VERILATOR_LINT) --top-module $$top -f $< || status=1; \
	done; \
	echo "lint: slang $<"; \
	$(SLANG_LINT) -f $< || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------

elab: $(patsubst rtl/%.f,elab-%,$(ELAB_LISTS))
	@if [ -z "$(ELAB_LISTS)" ]; then echo "elab: no file list in rtl/"; exit 1; fi
	@echo "elab: passed $(ELAB_LISTS)"

elab-%: rtl/%.f
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for top in $(call list_tops,$<); do \
	  echo "elab: $< $$top"; \
	  log=$(BUILD)/elab/$*-$$top.log; \
	  if ! $(call syn_lint,$$top,$<) > $$log 2>&1; then cat $$log; status=1; fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Each dv fragment appends to TESTS and defines the phony target test-NAME,
# which exits non-zero on failure. Fragments keep their files under $(BUILD).
TESTS     :=
TEST_JOBS ?= $(shell nproc)

# ----------------------------------------------------------------------------
# Verilator builds
# ----------------------------------------------------------------------------

# Testbench builds in Verilator, for their assertions and coverage. Every
# register and unknown value starts random, seeded by the test seed. Every
# build counts line, branch and cover-property points, and every run writes
# them to COV_DATA under the name NAME. The C++ is split so that it compiles
# in parallel, at a low optimisation level because builds outlast runs.
VLT_JOBS     ?= 2
VLT_OPT      ?= -O1
VLT_TB_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
                -Wno-lint -Wno-style -Wno-ZERODLY -Wno-UNOPTFLAT -Werror-USERERROR -Werror-USERFATAL \
                --coverage-line --coverage-user --output-split 20000 --output-split-cfuncs 2000 \
                -MAKEFLAGS "OPT_FAST=$(VLT_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(VLT_OPT)" \
                $(addprefix -I,$(INCLUDE_DIRS))
COV_DIR      := $(BUILD)/coverage
COV_DATA     := $(COV_DIR)/data

# $(call vlt_build,TOP,SOURCES,DIR[,JOBS])
vlt_build = mkdir -p $(3) && \
            if ! verilator $(VLT_TB_FLAGS) -j $(or $(4),$(VLT_JOBS)) --Mdir $(3) --top-module $(1) $(2) \
              > $(3)/build.log 2>&1; then tail -n 40 $(3)/build.log; exit 1; fi

# $(call vlt_exec,TOP,DIR,SEED,NAME)
vlt_exec = mkdir -p $(COV_DATA) && rm -f $(COV_DATA)/$(4).dat && \
           $(2)/V$(1) +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
             +verilator+coverage+file+$(COV_DATA)/$(4).dat

# $(call vlt_run,TOP,SOURCES,DIR,SEED,NAME)
vlt_run = $(call vlt_build,$(1),$(2),$(3)) && $(call vlt_exec,$(1),$(3),$(4),$(5))

FORMAL :=

# Units whose planted test bugs run in CI
MUTANT_UNITS := lq sq sb rrb dpipe mshr coh atom pf regs

-include dv/unit/*/unit.mk dv/tb/tb.mk dv/ref/ref.mk dv/mutants/mutants.mk
-include dv/formal/*/formal.mk
include syn/synth.mk syn/pnr.mk dv/gate/gate.mk

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Each proof runs under a wall-clock limit. A failed, undecided or timed-out
# task makes sby exit non-zero, and so does a missing solver.
FORMAL_TOOLS ?= sby yosys yices-smt2 bitwuzla
FORMAL_LIMIT ?= 1200

.PHONY: formal
formal:
	@if [ -z "$(FORMAL)" ]; then echo "formal: no proof in dv/formal/"; exit 1; fi
	@for command in $(FORMAL_TOOLS); do \
	  command -v $$command > /dev/null || { echo "formal: $$command not found"; exit 1; }; \
	done
	@yosys -q -p "help read_slang" > /dev/null || { echo "formal: yosys has no read_slang"; exit 1; }
	@failed=""; \
	for proof in $(FORMAL); do \
	  start=$$SECONDS; \
	  if timeout $(FORMAL_LIMIT) $(MAKE) --no-print-directory formal-$$proof; then \
	    echo "formal: $$proof passed ($$((SECONDS - start)) s)"; \
	  else \
	    echo "formal: $$proof FAILED or ran out of time ($$((SECONDS - start)) s)"; failed="$$failed $$proof"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed$$failed"; exit 1; fi; \
	echo "formal: passed $(FORMAL)"

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------

# Every top-level test also runs in the shared Verilator build as
# test-NAME-vlt. Those named in TB_VLT_IN_TEST are part of make test, and all
# of them are part of make coverage.
TB_VLT_TESTS   := $(addsuffix -vlt,$(TB_TESTS))
TB_VLT_IN_TEST ?= top-random4-vlt top-reset-vlt
TESTS          += $(filter $(TB_VLT_TESTS),$(TB_VLT_IN_TEST))

# Tests that fail for a reason listed in doc/known_issues.rst. In the
# Verilator build, top-fig-lock-vlt runs the program of top-fig-lock, which
# misses its target.
KNOWN_FAILING ?= top-fig-lock top-fig-lock-vlt top-rrb-p3 top-rrb-p3-vlt

test:
	@KNOWN_FAILING="$(KNOWN_FAILING)" TEST_JOBS=$(TEST_JOBS) MAKE="$(MAKE)" bash dv/run_tests.sh $(BUILD)/test $(TESTS)

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

# Line and branch points of rtl/ and the cover properties, from every
# Verilator run of the unit and top-level tests. A test named in
# COVERAGE_LEFT_OUT must have a row of kind "test" in the exclusion table,
# which gives the reason, and the report repeats it.
COVERAGE_ALL      := $(filter %_vlt,$(TESTS)) $(TB_VLT_TESTS)
COVERAGE_LEFT_OUT ?= top-fig-lock-vlt
COVERAGE_TESTS    ?= $(filter-out $(COVERAGE_LEFT_OUT),$(COVERAGE_ALL))
COVERAGE_EXCLUDE  := dv/coverage/exclusions.tsv
COVERAGE_MIN      ?= 90

.PHONY: coverage coverage-lock
coverage:
	@rm -rf $(COV_DATA) $(COV_DIR)/merged.dat $(COV_DIR)/annotated
	@status=0; \
	KNOWN_FAILING="$(KNOWN_FAILING)" TEST_JOBS=$(TEST_JOBS) MAKE="$(MAKE)" \
	  bash dv/run_tests.sh $(COV_DIR)/test $(COVERAGE_TESTS) || status=1; \
	files=$$(ls $(COV_DATA)/*.dat 2> /dev/null || true); \
	if [ -z "$$files" ]; then echo "coverage: no data in $(COV_DATA)"; exit 1; fi; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$files; \
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log; \
	python3 -B dv/coverage/coverage.py --merged $(COV_DIR)/merged.dat --data $(COV_DATA) \
	  --tests "$(COVERAGE_TESTS)" --all-tests "$(COVERAGE_ALL)" --known "$(KNOWN_FAILING)" \
	  --exclusions $(COVERAGE_EXCLUDE) --plan doc/test_plan.rst --out $(COV_DIR) \
	  --min-line $(COVERAGE_MIN) --min-branch $(COVERAGE_MIN) || status=1; \
	exit $$status

# The lock hand-off misses its target, and a Verilator run that ends in
# $fatal exits before it writes coverage data. coverage-lock therefore links
# the shared build with a runtime that writes the data first
# (dv/coverage/vlt_stop.cpp), runs COVERAGE_LOCK_ROUNDS rounds a mode, and
# lists in build/coverage/lock/compare.txt the points that it reaches and the
# merged data of the last make coverage does not. Any error but the missed
# snoop-squash target fails the run.
COVERAGE_LOCK_ROUNDS ?= 40
COVERAGE_LOCK_DIR    := $(COV_DIR)/lock
COVERAGE_LOCK_EXE    := $(COVERAGE_LOCK_DIR)/Vtb_grf_top
COVERAGE_LOCK_MISSED := target snoop_squashes_rrb missed|TEST FAILED fig_lock|Verilog \$$stop

coverage-lock:
	@test -s $(COV_DIR)/merged.dat || { echo "coverage-lock: run make coverage first"; exit 1; }
	@mkdir -p $(BUILD)/vlt $(COVERAGE_LOCK_DIR)
	flock $(BUILD)/vlt/tb_grf_top.lock $(MAKE) --no-print-directory $(TB_VLT_EXE)
	cp dv/coverage/vlt_stop.cpp $(TB_VLT_DIR)/grf_vlt_stop.cpp
	$(MAKE) --no-print-directory -C $(TB_VLT_DIR) -f Vtb_grf_top.mk grf_vlt_stop.o \
	  OPT_FAST=$(VLT_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(VLT_OPT) > $(COVERAGE_LOCK_DIR)/build.log 2>&1
	cd $(TB_VLT_DIR) && c++ grf_vlt_stop.o verilated_cov.o verilated_covergroup.o verilated_timing.o \
	  verilated_threads.o Vtb_grf_top__ALL.a -pthread -lpthread -latomic -o $(abspath $(COVERAGE_LOCK_EXE))
	rm -f $(COVERAGE_LOCK_DIR)/fig-lock.dat
	$(COVERAGE_LOCK_EXE) +verilator+rand+reset+2 +verilator+seed+42 +seed=42 \
	  +verilator+coverage+file+$(COVERAGE_LOCK_DIR)/fig-lock.dat +units=4 \
	  +verilator+error+limit+$(TB_VLT_ERROR_LIMIT) +test=fig_lock +rounds=$(COVERAGE_LOCK_ROUNDS) \
	  +trace=$(COVERAGE_LOCK_DIR)/fig-lock.trace > $(COVERAGE_LOCK_DIR)/fig-lock.log 2>&1 || true
	@if grep -E '%(Error|Fatal)' $(COVERAGE_LOCK_DIR)/fig-lock.log | grep -vE '$(COVERAGE_LOCK_MISSED)'; then \
	  echo "coverage-lock: errors in the run, log $(COVERAGE_LOCK_DIR)/fig-lock.log"; exit 1; fi
	@test -s $(COVERAGE_LOCK_DIR)/fig-lock.dat || { echo "coverage-lock: the run left no data"; exit 1; }
	python3 -B dv/coverage/coverage.py --merged $(COV_DIR)/merged.dat --out $(COVERAGE_LOCK_DIR) \
	  --extra $(COVERAGE_LOCK_DIR)/fig-lock.dat

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------

# Each model must finish within MODEL_LIMIT seconds on MODEL_THREADS threads.
# States are stored unpacked, which is faster and takes under a gigabyte.
MODELS        ?= $(wildcard dv/murphi/*.m)
MODEL_THREADS ?= 2
MODEL_FLAGS   := --threads $(MODEL_THREADS) --pack-state off
MODEL_CFLAGS  := -std=gnu11 -O2 -mcx16
MODEL_LIMIT   := 300

model: $(patsubst dv/murphi/%.m,model-%,$(MODELS))
	@if [ -z "$(MODELS)" ]; then echo "model: no model in dv/murphi/"; exit 1; fi
	@echo "model: passed $(MODELS)"

model-%: dv/murphi/%.m
	@mkdir -p $(BUILD)/model
	@echo "model: $<"
	rumur $(MODEL_FLAGS) --output $(BUILD)/model/$*.c $<
	cc $(MODEL_CFLAGS) -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	TIMEFORMAT="model: $* took %R s, %U s user"; time timeout $(MODEL_LIMIT) $(BUILD)/model/$*

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------

check-tools:
	@for command in make cc verilator slang $(TOOLS_CI); do \
	  command -v $$command > /dev/null || { echo "check-tools: $$command not found"; exit 1; }; \
	done
	@verilator --version
	@slang --version
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
