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

# Testbench build in Verilator, for its assertions and, later, coverage.
# Every register and unknown value starts random, seeded by the test seed.
VLT_JOBS     ?= 2
VLT_TB_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
                -Wno-lint -Wno-style -Wno-ZERODLY -Werror-USERERROR -Werror-USERFATAL \
                $(addprefix -I,$(INCLUDE_DIRS))

# $(call vlt_run,TOP,SOURCES,DIR,SEED)
vlt_run = mkdir -p $(3) && \
          if ! verilator $(VLT_TB_FLAGS) -j $(VLT_JOBS) --Mdir $(3) --top-module $(1) $(2) \
            > $(3)/build.log 2>&1; then tail -n 40 $(3)/build.log; exit 1; fi && \
          $(3)/V$(1) +verilator+rand+reset+2 +verilator+seed+$(4) +seed=$(4)

FORMAL :=

# Units whose planted test bugs run in CI
MUTANT_UNITS := lq sq sb rrb dpipe mshr coh atom pf regs

-include dv/unit/*/unit.mk dv/tb/tb.mk dv/ref/ref.mk dv/mutants/mutants.mk
-include dv/formal/*/formal.mk
include syn/synth.mk

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL))
	@if [ -z "$(FORMAL)" ]; then echo "formal: no proof in dv/formal/"; exit 1; fi
	@echo "formal: passed $(FORMAL)"

# Tests that fail for a reason listed in doc/known_issues.rst
KNOWN_FAILING ?= top-fig-lock top-random-set top-dr19 top-rrb-pin7 top-rrb-dr5 top-rrb-full

test:
	@KNOWN_FAILING="$(KNOWN_FAILING)" TEST_JOBS=$(TEST_JOBS) MAKE="$(MAKE)" bash dv/run_tests.sh $(BUILD)/test $(TESTS)

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------

MODELS       ?= $(wildcard dv/murphi/*.m)
MODEL_CFLAGS := -std=gnu11 -O2 -mcx16
MODEL_LIMIT  := 300

model: $(patsubst dv/murphi/%.m,model-%,$(MODELS))
	@if [ -z "$(MODELS)" ]; then echo "model: no model in dv/murphi/"; exit 1; fi
	@echo "model: passed $(MODELS)"

model-%: dv/murphi/%.m
	@mkdir -p $(BUILD)/model
	@echo "model: $<"
	rumur --output $(BUILD)/model/$*.c $<
	cc $(MODEL_CFLAGS) -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout $(MODEL_LIMIT) $(BUILD)/model/$*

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
