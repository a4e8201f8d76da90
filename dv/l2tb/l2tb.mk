# ============================================================================
# l2tb.mk
# Top-level tests of grf_l2_top
# ============================================================================

L2TB_BUILD   := $(BUILD)/l2tb
L2TB_RTL     ?= rtl/l2.f
L2TB_SVA      = $(wildcard dv/sva/grf_l2_*_sva.sv dv/sva/grf_ram_sp_sva.sv dv/sva/grf_ram_2p_sva.sv \
                  dv/sva/grf_clkgate_sva.sv dv/sva/grf_reset_sync_sva.sv)
L2TB_SOURCES  = $(MACRO_MODELS) +incdir+rtl/include -f $(L2TB_RTL) $(L2TB_SVA) -f dv/l2tb/tb.f

L2TB_TESTS := l2-read l2-writeback l2-snoop l2-recall l2-ent-order l2-park \
              l2-dr32 l2-dr33 l2-dr34-credits l2-dr35 l2-fig-hit \
              l2-reset l2-fill-err l2-regs l2-random l2-random-set l2-backpressure \
              l2-wb-snoop-late-credit l2-marked-wb-race l2-marked-shared-i \
              l2-marked-atonce-credit

L2TB_VLT_TESTS := $(addsuffix -vlt,$(L2TB_TESTS))

# Every test and its Verilator twin are part of make test, and the twins are
# part of make coverage as well
L2TB_VLT_IN_TEST ?= $(L2TB_VLT_TESTS)
TESTS            += $(L2TB_TESTS) $(filter $(L2TB_VLT_TESTS),$(L2TB_VLT_IN_TEST))

.PHONY: $(addprefix test-,$(L2TB_TESTS) $(L2TB_VLT_TESTS)) l2tb-lint

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# A run in the Verilator build when L2TB_VLT names it, else in the simulator.
# $(call l2tb_sim,SEED)
L2TB_VLT ?=
l2tb_sim = $(if $(L2TB_VLT),$(call vlt_exec,tb_grf_l2_top,$(L2TB_VLT_DIR),$(1),$(L2TB_VLT)) \
             +verilator+error+limit+$(TB_VLT_ERROR_LIMIT),$(call sim_run,tb_grf_l2_top,$(L2TB_SOURCES),$(1)))

# $(call l2tb_run,TEST,SEED[,PLUSARGS])
define l2tb_run
	@test -f $(L2TB_RTL) || { echo "l2tb: $(L2TB_RTL) not found, grf_l2_top cannot be built"; exit 1; }
	@mkdir -p $(L2TB_BUILD)
	$(call l2tb_sim,$(2)) +test=$(1) $(3)
endef

# Compiles the testbench and its checkers against L2TB_RTL
l2tb-lint:
	@test -f $(L2TB_RTL) || { echo "l2tb: $(L2TB_RTL) not found"; exit 1; }
	slang -Wextra -Wno-shadow-value --quiet --top tb_grf_l2_top $(addprefix -I ,$(INCLUDE_DIRS)) \
	  $(addprefix -v ,$(MACRO_MODELS)) -f $(L2TB_RTL) $(L2TB_SVA) -f dv/l2tb/tb.f

# ----------------------------------------------------------------------------
# Directed cases
# ----------------------------------------------------------------------------

test-l2-read:
	$(call l2tb_run,read,101)

test-l2-writeback:
	$(call l2tb_run,writeback,102)

test-l2-snoop:
	$(call l2tb_run,snoop,103)

test-l2-recall:
	$(call l2tb_run,recall,104)

# Entry request and snoop of one line swept from 8 cycles apart in one order
# to 8 in the other
test-l2-ent-order:
	$(call l2tb_run,ent_order,105)

test-l2-park:
	$(call l2tb_run,park,106)

# ----------------------------------------------------------------------------
# Design review cases at the L2's ports
# ----------------------------------------------------------------------------

test-l2-dr32:
	$(call l2tb_run,dr32,111)

test-l2-dr33:
	$(call l2tb_run,dr33,112)

test-l2-dr34-credits:
	$(call l2tb_run,dr34,113)

test-l2-dr35:
	$(call l2tb_run,dr35,114)

# Hit latency and streaming rate; prints FIGURE and TARGET lines
test-l2-fig-hit:
	$(call l2tb_run,fig_hit,115)

# ----------------------------------------------------------------------------
# Reset, errors, registers and random runs
# ----------------------------------------------------------------------------

test-l2-reset:
	$(call l2tb_run,reset,121)

test-l2-fill-err:
	$(call l2tb_run,fill_err,122)

test-l2-regs:
	$(call l2tb_run,regs,123)

test-l2-random:
	$(call l2tb_run,random,131,+cycles=30000)

test-l2-random-set:
	$(call l2tb_run,random_set,132,+cycles=30000)

test-l2-backpressure:
	$(call l2tb_run,backpressure,133,+cycles=30000)

# Fourteen lines of one set, REQ credits returned 1 to 40 cycles late and
# home snoops of lines the L2 owns, so that snoops meet dirty victims whose
# WriteBack waits for a credit
test-l2-wb-snoop-late-credit:
	$(call l2tb_run,wb_snoop_late_credit,141,+cycles=30000)

# Marked snoops that reach the LSU after their entry's free and the line's
# WriteBack, answered by the LSU before and after its WbAck
test-l2-marked-wb-race:
	$(call l2tb_run,marked_wb_race,142)

# Marked SnpShared answered I by the LSU: released with the L2's copy clean
# and dirty at park, and served at once after the entry's free. Each answer is
# followed by another agent's write and a read of the line.
test-l2-marked-shared-i:
	$(call l2tb_run,marked_shared_i,151)

# Marked snoops swept against the free of their entry, some served at once,
# beside parked snoops released in the same window, with RSP-out credits
# returned 10 to 60 cycles late
test-l2-marked-atonce-credit:
	$(call l2tb_run,marked_atonce_credit,152)

# ----------------------------------------------------------------------------
# Verilator build, shared by every run
# ----------------------------------------------------------------------------

L2TB_VLT_DIR  := $(BUILD)/vlt/tb_grf_l2_top
L2TB_VLT_EXE  := $(L2TB_VLT_DIR)/Vtb_grf_l2_top
L2TB_VLT_DEPS  = $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh dv/sva/*.sv dv/l2tb/*.sv dv/l2tb/*.svh \
                   dv/tb/tb_rand.svh) $(MACRO_MODELS)

$(L2TB_VLT_EXE): $(L2TB_VLT_DEPS)
	@test -f $(L2TB_RTL) || { echo "l2tb: $(L2TB_RTL) not found, grf_l2_top cannot be built"; exit 1; }
	$(call vlt_build,tb_grf_l2_top,$(L2TB_SOURCES),$(L2TB_VLT_DIR))
	@touch $@

# test-NAME-vlt runs test-NAME in that build. A failed assertion does not
# stop a Verilator run, so the log is searched for errors.
$(addprefix test-,$(L2TB_VLT_TESTS)): test-%-vlt:
	@mkdir -p $(BUILD)/vlt
	flock $(BUILD)/vlt/tb_grf_l2_top.lock $(MAKE) --no-print-directory $(L2TB_VLT_EXE)
	$(MAKE) --no-print-directory test-$* L2TB_VLT=$*-vlt 2>&1 | tee $(BUILD)/vlt/$*.log
	@test -s $(COV_DATA)/$*-vlt.dat || { echo "l2tb: test-$* left no Verilator data"; exit 1; }
	@if grep -q '%Error' $(BUILD)/vlt/$*.log; then \
	  echo "l2tb: $$(grep -c '%Error' $(BUILD)/vlt/$*.log) errors in test-$*-vlt"; exit 1; fi
