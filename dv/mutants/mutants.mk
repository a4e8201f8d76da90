# ============================================================================
# mutants.mk : mutation testing of the unit tests
# ============================================================================

MUTANT_TABLE   ?= dv/mutants/mutants.tsv
MUTANT_UNITS   ?=
MUTANT_IDS     ?=
MUTANT_JOBS    ?= $(shell nproc)
MUTANT_TIMEOUT ?= 300
MUTANT_DIR     := $(BUILD)/mutants

MUTANT_SEED       ?=
MUTANT_COUNT      ?= 30
MUTANT_DRAW_UNITS ?= lq sq sb rrb dpipe mshr coh atom pf regs

# A later draw takes at least one row from these files, and prints its rows
# unless MUTANT_WRITE=1
MUTANT_DRAW_FILES ?= rtl/rrb/*.v rtl/sb/grf_sb_drain.v
MUTANT_WRITE      ?=

# ----------------------------------------------------------------------------
# Build checks
# ----------------------------------------------------------------------------

# Each copy must pass these before its test runs, so that a mutant which does
# not compile is reported as not built instead of killed. {rtl} is replaced by
# the name of the row's RTL file list (l2 for every L2 unit) and {bench} by its
# unit testbench (l2_chk for l2_pipe). Some testbenches take the macro models
# from their make fragment rather than tb.f, so the check adds them all.
MUTANT_CHECK_RTL := slang --quiet $(addprefix -I ,$(INCLUDE_DIRS)) $(addprefix -v ,$(MACRO_MODELS)) -f rtl/{rtl}.f
MUTANT_CHECK_SIM := $(if $(value sim_build),$(call sim_build,tb_grf_{bench},-f dv/unit/{bench}/tb.f $(MACRO_MODELS)))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------

.PHONY: mutants mutants-draw

mutants:
	@$(call ci_timed,mutants,nice -n $(test_nice) python3 -B dv/mutants/run.py --table $(MUTANT_TABLE) \
	  --units "$(MUTANT_UNITS)" --work $(MUTANT_DIR) $(if $(MUTANT_IDS),--ids "$(MUTANT_IDS)") \
	  --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --make "$(MAKE)" --check '$(MUTANT_CHECK_RTL)' --check '$(MUTANT_CHECK_SIM)')

mutants-draw:
	python3 -B dv/mutants/draw.py --table $(MUTANT_TABLE) $(if $(MUTANT_SEED),--seed $(MUTANT_SEED)) \
	  --count $(MUTANT_COUNT) --units "$(MUTANT_DRAW_UNITS)" --files "$(MUTANT_DRAW_FILES)" \
	  $(if $(filter 1,$(MUTANT_WRITE)),--write)
