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

TOPS_common  := grf_ram_sp grf_ram_2p grf_clkgate grf_reset_sync grf_fifo
TOPS_grf_top := grf_top
TOPS_l2      := grf_l2_top grf_l2_pipe grf_l2_chk grf_l2_up grf_l2_coh grf_l2_data grf_l2_mshr grf_l2_regs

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
	@$(call ci_timed,lint-$*,status=0; \
	  for top in $(call list_tops,$<); do \
	    echo "lint: verilator $< $$top"; \
	    $(VERILATOR_LINT) --top-module $$top -f $< || status=1; \
	  done; \
	  echo "lint: slang $<"; \
	  $(SLANG_LINT) -f $< || status=1; \
	  exit $$status)

# ----------------------------------------------------------------------------
# Elaboration by synthesis
# ----------------------------------------------------------------------------

elab: $(patsubst rtl/%.f,elab-%,$(ELAB_LISTS))
	@if [ -z "$(ELAB_LISTS)" ]; then echo "elab: no file list in rtl/"; exit 1; fi
	@echo "elab: passed $(ELAB_LISTS)"

elab-%: rtl/%.f
	@mkdir -p $(BUILD)/elab
	@$(call ci_timed,elab-$*,status=0; \
	  for top in $(call list_tops,$<); do \
	    echo "elab: $< $$top"; \
	    log=$(BUILD)/elab/$*-$$top.log; \
	    if ! $(call syn_lint,$$top,$<) > $$log 2>&1; then cat $$log; status=1; fi; \
	  done; \
	  exit $$status)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

# Each dv fragment appends to TESTS and defines the phony target test-NAME,
# which exits non-zero on failure. Fragments keep their files under $(BUILD).
# A make without -j runs TEST_JOBS tests at a time, and one with -j shares
# its job slots among the tests, the builds and the proofs. A test started
# while a proof task runs is niced by TEST_NICE, so that the proofs take the
# cores first when the machine has more work than cores. Later tests run at
# normal priority, because on a shared machine a niced run falls far behind.
TESTS      :=
TEST_JOBS  ?= $(shell nproc)
TEST_LIMIT ?= 3600
TEST_NICE  ?= 10
TEST_DIR   := $(BUILD)/test

# Priority of a test or mutant run started now
test_nice = $$(ls $(FORMAL_DIR)/*.running > /dev/null 2>&1 && echo $(TEST_NICE) || echo 0)

# $(call test_results,NAMES): the result file of each test
test_results = $(patsubst %,$(TEST_DIR)/%.result,$(1))

# Set in recipes when make runs under -j
under_jobserver = $(findstring jobserver,$(MAKEFLAGS))

# ----------------------------------------------------------------------------
# Verilator builds
# ----------------------------------------------------------------------------

# Testbench builds in Verilator, for their assertions and coverage. Every
# register and unknown value starts random, seeded by the test seed. Every
# build counts line, branch and cover-property points, and every run writes
# them to COV_DATA under the name NAME. The C++ is split so that it compiles
# in parallel, at a low optimisation level because builds outlast runs.
# Under make -j the C++ compiles in the job slots of that make, and without
# -j on VLT_JOBS cores. Verilation itself takes VLT_VERILATE_JOBS threads.
# Unit builds, whose runs take a few seconds, compile at VLT_UNIT_OPT, which
# cut the CPU time of a unit build by a quarter.
VLT_JOBS          ?= 2
VLT_VERILATE_JOBS ?= 1
VLT_OPT           ?= -O1
VLT_UNIT_OPT      ?= -O0
VLT_TB_FLAGS      := --main --exe --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
                     -Wno-lint -Wno-style -Wno-ZERODLY -Wno-UNOPTFLAT -Werror-USERERROR -Werror-USERFATAL \
                     --coverage-line --coverage-user --output-split 20000 --output-split-cfuncs 2000 \
                     $(addprefix -I,$(INCLUDE_DIRS))
vlt_make_vars      = OPT_FAST=$(1) OPT_SLOW=-O0 OPT_GLOBAL=$(1)
COV_DIR           := $(BUILD)/coverage
COV_DATA          := $(COV_DIR)/data

# $(call vlt_build,TOP,SOURCES,DIR[,OPT])
vlt_build = mkdir -p $(3) && \
            if ! { verilator $(VLT_TB_FLAGS) --verilate-jobs $(VLT_VERILATE_JOBS) --Mdir $(3) \
                     --top-module $(1) $(2) && \
                   $(MAKE) --no-print-directory -C $(3) -f V$(1).mk $(call vlt_make_vars,$(or $(4),$(VLT_OPT))) \
                     $(if $(under_jobserver),,-j $(VLT_JOBS)); } > $(3)/build.log 2>&1; then \
              tail -n 40 $(3)/build.log; exit 1; fi

# $(call vlt_exec,TOP,DIR,SEED,NAME)
vlt_exec = mkdir -p $(COV_DATA) && rm -f $(COV_DATA)/$(4).dat && \
           $(2)/V$(1) +verilator+rand+reset+2 +verilator+seed+$(3) +seed=$(3) \
             +verilator+coverage+file+$(COV_DATA)/$(4).dat

# Sources that every unit build may read
VLT_UNIT_DEPS = $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh $(MACRO_MODELS) dv/sva/*.sv dv/unit/*/*)

# $(eval $(call vlt_unit,NAME,TOP,SOURCES,DIR)): the rule of the build
# DIR/VTOP of the unit test NAME, which names the build as its prerequisite.
# Every such build is listed in VLT_UNIT_EXES.
define vlt_unit
VLT_UNIT_EXES += $(4)/V$(2)

$(4)/V$(2): $$(VLT_UNIT_DEPS)
	@$$(call ci_timed,build-$(1),$$(call vlt_build,$(2),$(3),$(4),$$(VLT_UNIT_OPT)))
	@touch $$@
endef

VLT_UNIT_EXES :=

FORMAL :=

# Units whose planted test bugs run in CI
MUTANT_UNITS := lq sq sb rrb dpipe mshr coh atom pf regs \
                l2_pipe l2_chk l2_up l2_coh l2_data l2_mshr l2_regs

-include dv/unit/*/unit.mk dv/tb/tb.mk dv/l2tb/l2tb.mk dv/cltb/cltb.mk dv/ref/ref.mk dv/mutants/mutants.mk
-include dv/formal/*/formal.mk
include syn/synth.mk syn/pnr.mk dv/gate/gate.mk

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Each task of a proof runs as a job of its own under a wall-clock limit, so
# that under make -j the tasks of every proof run side by side in its job
# slots. A proof lists its tasks in FORMAL_TASKS_NAME, and one that does not
# runs whole. A task's limit is FORMAL_LIMIT_NAME.TASK where its formal.mk
# sets one, and FORMAL_LIMIT otherwise. A failed, undecided or timed-out task
# makes sby exit non-zero, and so does a missing solver.
FORMAL_TOOLS ?= sby yosys yices-smt2 bitwuzla
FORMAL_LIMIT ?= 1500
FORMAL_DIR   := $(BUILD)/formal

# $(call formal_jobs,PROOFS): PROOF.TASK for each task, or PROOF
formal_jobs    = $(foreach proof,$(1),$(or $(addprefix $(proof).,$(FORMAL_TASKS_$(proof))),$(proof)))
formal_results = $(patsubst %,$(FORMAL_DIR)/%.result,$(1))
formal_limit   = $(or $(FORMAL_LIMIT_$(1)),$(FORMAL_LIMIT))

.PHONY: formal FORCE
formal: $(call formal_results,$(call formal_jobs,$(FORMAL)))
	@if [ -z "$(FORMAL)" ]; then echo "formal: no proof in dv/formal/"; exit 1; fi
	@for command in $(FORMAL_TOOLS); do \
	  command -v $$command > /dev/null || { echo "formal: $$command not found"; exit 1; }; \
	done
	@yosys -q -p "help read_slang" > /dev/null || { echo "formal: yosys has no read_slang"; exit 1; }
	@failed=""; \
	for job in $(call formal_jobs,$(FORMAL)); do \
	  cat $(FORMAL_DIR)/$$job.result 2> /dev/null || echo "formal: $$job did not run"; \
	  if ! grep -q ' passed ' $(FORMAL_DIR)/$$job.result 2> /dev/null; then \
	    failed="$$failed $$job"; tail -n 20 $(FORMAL_DIR)/$$job.log 2> /dev/null; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "formal: failed$$failed"; exit 1; fi; \
	echo "formal: passed $(FORMAL)"

$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@touch $(FORMAL_DIR)/$*.running; \
	start=$$SECONDS; \
	if timeout $(call formal_limit,$*) $(MAKE) --no-print-directory formal-$(firstword $(subst ., ,$*)) \
	     FORMAL_TASK=$(word 2,$(subst ., ,$*)) > $(FORMAL_DIR)/$*.log 2>&1; then \
	  echo "formal: $* passed ($$((SECONDS - start)) s of $(call formal_limit,$*) s)" | tee $@; \
	else \
	  echo "formal: $* FAILED or ran out of $(call formal_limit,$*) s ($$((SECONDS - start)) s)," \
	    "log $(FORMAL_DIR)/$*.log" | tee $@; \
	fi; \
	rm -f $(FORMAL_DIR)/$*.running

# ----------------------------------------------------------------------------
# Test runs
# ----------------------------------------------------------------------------

# Every top-level test also runs in the shared Verilator build as
# test-NAME-vlt. make test runs all of them but those that coverage leaves
# out, and their data is the data of make coverage.
COVERAGE_LEFT_OUT ?= top-fig-lock-vlt
TB_VLT_TESTS      := $(addsuffix -vlt,$(TB_TESTS))
TESTS             += $(filter-out $(COVERAGE_LEFT_OUT),$(TB_VLT_TESTS))

# Tests that fail for a reason listed in doc/known_issues.rst. In the
# Verilator build, top-fig-lock-vlt runs the program of top-fig-lock, which
# misses its target.
KNOWN_FAILING ?= top-fig-lock top-fig-lock-vlt top-rrb-p3 top-rrb-p3-vlt

# Each known failing test names its failure in KNOWN_REASON_NAME, an
# extended regular expression without single quotes or groups, whose
# alternatives are the error lines that the failure prints. A failed run
# counts as known only when every alternative matches an error line of its
# log and every error line matches one of them (dv/run_tests.sh). The error
# count of TEST FAILED is part of the reason, so that any further error of
# the testbench fails the run, and the trace check must pass. After $fatal,
# Verilator adds a line for the $stop that ends the run.
KNOWN_REASON_top-fig-lock     := target snoop_squashes_rrb missed: |TEST FAILED fig_lock, 1 errors$$|^tb: fig-lock: the simulation failed$$
KNOWN_REASON_top-fig-lock-vlt := $(KNOWN_REASON_top-fig-lock)|: Verilog \$$stop$$
KNOWN_REASON_top-rrb-p3       := p3_cancel not built: |TEST FAILED p3_cancel, 1 errors$$|^tb: rrb-p3: the simulation failed$$
KNOWN_REASON_top-rrb-p3-vlt   := $(KNOWN_REASON_top-rrb-p3)|: Verilog \$$stop$$

# Environment of a summary: the list and one KNOWN_REASON_ variable per test,
# with underscores for the dashes of its name
known_env = KNOWN_FAILING="$(KNOWN_FAILING)" \
            $(foreach test,$(KNOWN_FAILING),KNOWN_REASON_$(subst -,_,$(test))='$(KNOWN_REASON_$(test))')

# make test and make coverage run their tests in one make of their own,
# under -j TEST_JOBS unless they already run under -j, so that a make that
# asks for both runs each test once. test-summary and coverage-report do the
# same in the calling make.
TEST_GOALS = $(filter test-summary coverage-report,$(patsubst test,test-summary,$(patsubst coverage,coverage-report,$(MAKECMDGOALS))))

.PHONY: test test-runs test-summary test-results-clean test-builds
test: test-runs

test-runs:
	@$(MAKE) --no-print-directory -k $(if $(under_jobserver),,-j $(TEST_JOBS)) $(or $(TEST_GOALS),test-summary)

test-summary: $(call test_results,$(TESTS))
	@$(known_env) bash dv/run_tests.sh summary $(TEST_DIR) $(TEST_DIR)/summary.txt $(TESTS)

# Every result is made afresh, and none is left from an earlier make
$(TEST_DIR)/%.result: FORCE | test-results-clean test-builds
	@TEST_LIMIT=$(TEST_LIMIT) MAKE="$(MAKE)" nice -n $(test_nice) bash dv/run_tests.sh run $(TEST_DIR) $*

test-results-clean:
	@rm -f $(TEST_DIR)/*.result

# The builds that tests share are made before any test starts, because a
# compile that waits for job slots behind test runs gets few of them and
# holds up every test that needs it. The Verilator build of the top comes
# first, as the longest. A build that fails leaves its log and fails the
# tests that need it, and the other tests still run.
TEST_BUILDS = $(TB_VLT_EXE) $(L2TB_VLT_EXE) $(TB_SIM_MODELS) $(VLT_UNIT_EXES)

test-builds:
	@$(MAKE) --no-print-directory -s -k $(TEST_BUILDS) || echo "test: a shared build failed"

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------

# Line and branch points of rtl/ and the cover properties, from the
# Verilator runs of the unit and top-level tests in make test. A test named
# in COVERAGE_LEFT_OUT must have a row of kind "test" in the exclusion table,
# which gives the reason, and the report repeats it.
COVERAGE_ALL      := $(filter %_vlt,$(TESTS)) $(TB_VLT_TESTS) $(L2TB_VLT_TESTS)
COVERAGE_TESTS    ?= $(filter-out $(COVERAGE_LEFT_OUT),$(COVERAGE_ALL))
COVERAGE_EXCLUDE  := dv/coverage/exclusions.tsv
COVERAGE_MIN      ?= 90

.PHONY: coverage coverage-report coverage-lock
coverage: test-runs

# Only the data of the listed tests is merged. Each run removes its own data
# before it starts.
coverage-report: $(call test_results,$(COVERAGE_TESTS))
	@rm -rf $(COV_DIR)/merged.dat $(COV_DIR)/annotated
	@status=0; \
	$(known_env) bash dv/run_tests.sh summary $(TEST_DIR) $(COV_DIR)/test/summary.txt \
	  $(COVERAGE_TESTS) || status=1; \
	files=$$(ls $(foreach test,$(COVERAGE_TESTS),$(COV_DATA)/$(test).dat $(COV_DATA)/$(test).*.dat) \
	  2> /dev/null || true); \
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
# Continuous integration
# ----------------------------------------------------------------------------

# .ci/run calls make -k -j ci. Every test, proof, build and lint job is a
# target of that one make, and a check that passed leaves CI_DIR/CHECK.passed.
# The proof tasks start first, then the shared builds with lint and elab,
# and the tests and planted bugs start once the shared builds are done. Each
# group starts its longest jobs first, by the seconds of CI_DURATIONS, and a
# job not in the table starts after those that are.
CI_CHECKS    := lint test elab mutants coverage formal
CI_DIR       := $(BUILD)/ci
CI_TIMES     := $(CI_DIR)/seconds
CI_DURATIONS := .ci/durations.tsv

# $(call ci_timed,JOB,COMMAND): runs COMMAND and keeps its seconds for
# make ci-durations
ci_timed = ( start=$$SECONDS; status=0; ( $(2) ) || status=$$?; mkdir -p $(CI_TIMES); \
             printf '%s\t%s\n' $(1) $$((SECONDS - start)) > $(CI_TIMES)/$(1); exit $$status )

# $(call ci_target,JOB): the target of a job of the table
ci_target = $(strip $(if $(filter formal-%,$(1)),$(call formal_results,$(1:formal-%=%)), \
              $(if $(filter lint-% elab-% mutants test-builds,$(1)),$(1), \
              $(call test_results,$(1)))))

CI_PROOF_JOBS := $(addprefix formal-,$(call formal_jobs,$(FORMAL)))
CI_CHECK_JOBS := $(patsubst rtl/%.f,lint-%,$(LINT_LISTS)) $(patsubst rtl/%.f,elab-%,$(ELAB_LISTS))
CI_TEST_JOBS  := mutants $(sort $(TESTS) $(COVERAGE_TESTS))
CI_LONGEST    := $(shell sed -e 's/\#.*//' $(CI_DURATIONS) 2> /dev/null | sort -k2,2nr | cut -f1)
ci_longest     = $(filter $(1),$(CI_LONGEST)) $(filter-out $(CI_LONGEST),$(1))
CI_ORDER      := $(call ci_longest,$(CI_PROOF_JOBS)) test-builds $(call ci_longest,$(CI_CHECK_JOBS)) \
                 $(call ci_longest,$(CI_TEST_JOBS))

# The threads of the mutant runner wait on the jobserver and take each slot
# that frees up ahead of make, which then starts none of its own jobs until
# the mutants end, so they are held to a few slots.
CI_MUTANT_JOBS ?= 3

.PHONY: ci ci-durations $(addprefix ci-,$(CI_CHECKS))
ci: MUTANT_JOBS = $(CI_MUTANT_JOBS)
ci: $(foreach job,$(CI_ORDER),$(call ci_target,$(job))) $(addprefix ci-,$(CI_CHECKS))

# The planted bugs run simulations, so in make ci they wait for the shared
# builds like the tests
ifneq ($(filter ci,$(MAKECMDGOALS)),)
mutants: | test-builds
endif

ci-lint: lint
ci-test: test-summary
ci-elab: elab
ci-mutants: mutants
ci-coverage: coverage-report
ci-formal: formal

$(addprefix ci-,$(CI_CHECKS)):
	@mkdir -p $(CI_DIR) && touch $(CI_DIR)/$(@:ci-%=%).passed

# Prints the seconds of each job of the last run, for the table
ci-durations:
	@{ cat $(TEST_DIR)/*.result $(FORMAL_DIR)/*.result $(CI_TIMES)/* 2> /dev/null || true; } | \
	  sed -E 's/^(PASS|FAIL) ([^ ]+) \(([0-9]+) s\).*/\2\t\3/; s/^formal: ([^ ]+) [^(]*\(([0-9]+) s.*/formal-\1\t\2/' | \
	  sort -k2,2nr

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
