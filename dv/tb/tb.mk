# ============================================================================
# tb.mk
# Top-level tests of grf_top
# ============================================================================

TB_BUILD    := $(BUILD)/tb
TB_LIST     ?= dv/tb/tb.f
TB_SOURCES   = $(MACRO_MODELS) -f $(TB_LIST)
TB_SOURCES4  = +define+TB_NCORES=4 $(TB_SOURCES)
TB_LITMUS   := $(sort $(wildcard dv/tests/cases/litmus/*.lit))
TB_ITERS    ?= 20
TB_OPS      ?= 1500
TB_REF      := python3 dv/ref/grf_ref.py
TB_LIT      := python3 dv/tb/tb_litmus.py

TB_TESTS := top-litmus-tso top-litmus-rrb top-litmus-rvwmo \
            top-random2 top-random4 top-random4-wmo top-random-set \
            top-reset top-fill-err top-fill-err-rrb top-fill-err-wmo \
            top-backpressure top-directed top-directed-wmo \
            top-fig-store top-fig-lock top-fig-wayreads

TESTS += $(TB_TESTS)

.PHONY: $(addprefix test-,$(TB_TESTS))

# ----------------------------------------------------------------------------
# Simulator models, shared by every top-level run
# ----------------------------------------------------------------------------

# A random run of no operations puts each model in the simulator's cache
# before the tests start, so that tests started together do not each compile
# it. The tests do not wait for its result, because a model that does not
# build fails every test that uses it.
TB_SIM_MODEL_NAMES  := top2 top4
TB_SIM_MODELS       := $(patsubst %,$(BUILD)/tb/model-%.done,$(TB_SIM_MODEL_NAMES))
TB_SIM_SOURCES_top2  = $(TB_SOURCES)
TB_SIM_SOURCES_top4  = $(TB_SOURCES4)

$(BUILD)/tb/model-%.done:
	@mkdir -p $(@D)
	@if $(call ci_timed,tb-sim-$*,$(call sim_run,tb_grf_top,$(TB_SIM_SOURCES_$*),1) +test=random +ops=0 \
	       > $(@D)/model-$*.log 2>&1); \
	then touch $@; else echo "tb: the run of model $* failed, log $(@D)/model-$*.log"; fi

# ----------------------------------------------------------------------------
# Verilator build, shared by every top-level run
# ----------------------------------------------------------------------------

# It always holds four units. A run on two sets +units=2, which keeps the
# other two in reset and away from the home and the trace.
TB_VLT_DIR  := $(BUILD)/vlt/tb_grf_top
TB_VLT_EXE  := $(TB_VLT_DIR)/Vtb_grf_top
TB_VLT_DEPS := $(wildcard rtl/*.f rtl/*.v rtl/*/*.v rtl/include/*.vh $(MACRO_MODELS) dv/sva/*.sv \
                 dv/tb/*.sv dv/tb/*.svh) $(TB_LIST)

$(TB_VLT_EXE): $(TB_VLT_DEPS)
	@$(call ci_timed,tb-vlt,$(call vlt_build,tb_grf_top,$(TB_SOURCES4),$(TB_VLT_DIR)))
	@touch $@

# test-NAME-vlt runs test-NAME in that build, with its own trace folder.
# TB_VLT names the run and its coverage data. Tests started in parallel
# wait for one another at the build.
TB_VLT ?=

# A failed assertion does not stop the run, so that its coverage data is
# complete. Verilator then exits 0, so the log is searched for errors.
TB_VLT_ERROR_LIMIT ?= 1000

# $(call tb_sim,SOURCES,SEED)
# Any define of the test's own sources other than TB_NCORES would check
# another design, so such a Verilator run fails without running.
tb_vlt_defines = $(strip $(filter-out +define+TB_NCORES=4,$(filter +define+%,$(1))))
tb_sim = $(if $(TB_VLT),$(if $(call tb_vlt_defines,$(1)),{ echo "tb: $(call tb_vlt_defines,$(1)) \
           needs a Verilator build of its own"; exit 1; } && )$(call vlt_exec,tb_grf_top,$(TB_VLT_DIR),$(2),$(TB_VLT)) \
           +units=$(if $(findstring TB_NCORES=4,$(1)),4,2) +verilator+error+limit+$(TB_VLT_ERROR_LIMIT), \
           $(call sim_run,tb_grf_top,$(1),$(2)))

test-top-%-vlt:
	@mkdir -p $(BUILD)/vlt
	flock $(BUILD)/vlt/tb_grf_top.lock $(MAKE) --no-print-directory $(TB_VLT_EXE)
	$(MAKE) --no-print-directory test-top-$* TB_VLT=top-$*-vlt TB_BUILD=$(BUILD)/vlt/top-$* 2>&1 \
	  | tee $(BUILD)/vlt/top-$*.log
	@test -s $(COV_DATA)/top-$*-vlt.dat || { echo "tb: test-top-$* left no Verilator data"; exit 1; }
	@if grep -q '%Error' $(BUILD)/vlt/top-$*.log; then \
	  echo "tb: $$(grep -c '%Error' $(BUILD)/vlt/top-$*.log) errors in test-top-$*-vlt"; exit 1; fi

# $(call tb_check,NAME,MODEL): the trace of run NAME has a legal global order
tb_check = $(TB_REF) check $(TB_BUILD)/$(1).trace --model $(2)

# ----------------------------------------------------------------------------
# Litmus tests, four units, every test in dv/tests/cases/litmus
# ----------------------------------------------------------------------------

# Litmus values repeat, so every iteration leaves its own trace, NAME.trace.N.
# $(call tb_litmus,NAME,MODE,MODEL,SEED)
define tb_litmus
	@mkdir -p $(TB_BUILD)
	rm -f $(TB_BUILD)/$(1).trace.*
	$(TB_LIT) pack $(TB_BUILD)/$(1).prog $(TB_LITMUS)
	$(call tb_sim,$(TB_SOURCES4),$(4)) +test=litmus +mode=$(2) +iters=$(TB_ITERS) \
	  +prefix_stores=20 +prog=$(TB_BUILD)/$(1).prog +outcomes=$(TB_BUILD)/$(1).out \
	  +trace=$(TB_BUILD)/$(1).trace
	$(TB_LIT) judge $(TB_BUILD)/$(1).out --model $(3) $(TB_LITMUS)
	$(TB_LIT) traces --model $(3) $(TB_BUILD)/$(1).trace.* > $(TB_BUILD)/$(1).traces.log \
	  || { tail -n 20 $(TB_BUILD)/$(1).traces.log; exit 1; }
	tail -n 1 $(TB_BUILD)/$(1).traces.log
	$(call tb_check,$(1),$(3))
endef

test-top-litmus-tso:
	$(call tb_litmus,litmus-tso,tso,tso,11)

test-top-litmus-rrb:
	$(call tb_litmus,litmus-rrb,rrb,tso,12)

test-top-litmus-rvwmo:
	$(call tb_litmus,litmus-rvwmo,rvwmo,rvwmo,13)

# ----------------------------------------------------------------------------
# Random runs
# ----------------------------------------------------------------------------

# $(call tb_run,NAME,SOURCES,SEED,MODEL,PLUSARGS)
# The trace is checked whether the simulation passed or not, and the test
# fails if either fails, with a line for each.
define tb_run
	@mkdir -p $(TB_BUILD)
	@rm -f $(TB_BUILD)/$(1).trace $(TB_BUILD)/$(1).failed
	$(call tb_sim,$(2),$(3)) $(5) +trace=$(TB_BUILD)/$(1).trace \
	  || echo "the simulation failed" >> $(TB_BUILD)/$(1).failed
	$(call tb_check,$(1),$(4)) || echo "the trace check failed" >> $(TB_BUILD)/$(1).failed
	@if [ -e $(TB_BUILD)/$(1).failed ]; then sed 's/^/tb: $(1): /' $(TB_BUILD)/$(1).failed; exit 1; fi
endef

test-top-random2:
	$(call tb_run,random2,$(TB_SOURCES),21,tso,+test=random +ops=$(TB_OPS) +devices +flush=20 +recall=20)

test-top-random4:
	$(call tb_run,random4,$(TB_SOURCES4),22,tso,+test=random +ops=$(TB_OPS) +switch=tso +flush=10 +recall=10)

test-top-random4-wmo:
	$(call tb_run,random4-wmo,$(TB_SOURCES4),23,rvwmo,+test=random +mode=rvwmo +ops=$(TB_OPS) +switch=all +devices)

# Every line in one set, so that ways are pinned and dirty lines evicted
# under parked requests
test-top-random-set:
	$(call tb_run,random-set,$(TB_SOURCES),25,tso,+test=random +mode=rrb +same_set +ops=$(TB_OPS) +recall=20)

# ----------------------------------------------------------------------------
# Reset, errors and backpressure
# ----------------------------------------------------------------------------

test-top-reset:
	$(call tb_run,reset,$(TB_SOURCES),31,tso,+test=reset)

test-top-fill-err:
	$(call tb_run,fill-err,$(TB_SOURCES),32,tso,+test=fill_err +mode=tso)

test-top-fill-err-rrb:
	$(call tb_run,fill-err-rrb,$(TB_SOURCES),33,tso,+test=fill_err +mode=rrb)

test-top-fill-err-wmo:
	$(call tb_run,fill-err-wmo,$(TB_SOURCES),34,rvwmo,+test=fill_err +mode=rvwmo)

test-top-backpressure:
	$(call tb_run,backpressure,$(TB_SOURCES),35,tso,+test=backpressure +ops=3000 +flush=10)

test-top-directed:
	$(call tb_run,directed,$(TB_SOURCES),36,tso,+test=directed +mode=tso)

test-top-directed-wmo:
	$(call tb_run,directed-wmo,$(TB_SOURCES),37,rvwmo,+test=directed +mode=rvwmo)

# ----------------------------------------------------------------------------
# Measurements of the targets; each prints FIGURE and TARGET lines
# ----------------------------------------------------------------------------

test-top-fig-store:
	$(call tb_run,fig-store,$(TB_SOURCES),41,tso,+test=fig_store)

# The figure is taken with seed 42; other seeds show its spread
TB_LOCK_SEED ?= 42

test-top-fig-lock:
	$(call tb_run,fig-lock,$(TB_SOURCES4),$(TB_LOCK_SEED),tso,+test=fig_lock)

test-top-fig-wayreads:
	$(call tb_run,fig-wayreads,$(TB_SOURCES),43,tso,+test=fig_wayreads)

# ============================================================================
# Request reorder buffer at the top level: directed cases and two-unit litmus
# ============================================================================

TB_LITMUS2 = $(shell $(TB_LIT) select --max-cores 2 $(TB_LITMUS))

TB_TESTS_RRB := top-litmus2-tso top-litmus2-rrb top-litmus2-rvwmo

TB_TESTS += $(TB_TESTS_RRB)
TESTS    += $(TB_TESTS_RRB)

.PHONY: $(addprefix test-,$(TB_TESTS_RRB))

# ----------------------------------------------------------------------------
# Litmus tests on two units; tests with more threads are left out
# ----------------------------------------------------------------------------

# $(call tb_litmus2,NAME,MODE,MODEL,SEED)
define tb_litmus2
	@mkdir -p $(TB_BUILD)
	rm -f $(TB_BUILD)/$(1).trace.*
	$(TB_LIT) pack $(TB_BUILD)/$(1).prog $(TB_LITMUS2)
	$(call tb_sim,$(TB_SOURCES),$(4)) +test=litmus +mode=$(2) +iters=$(TB_ITERS) \
	  +prefix_stores=20 +prog=$(TB_BUILD)/$(1).prog +outcomes=$(TB_BUILD)/$(1).out \
	  +trace=$(TB_BUILD)/$(1).trace
	$(TB_LIT) judge $(TB_BUILD)/$(1).out --model $(3) $(TB_LITMUS2)
	$(TB_LIT) traces --model $(3) $(TB_BUILD)/$(1).trace.* > $(TB_BUILD)/$(1).traces.log \
	  || { tail -n 20 $(TB_BUILD)/$(1).traces.log; exit 1; }
	tail -n 1 $(TB_BUILD)/$(1).traces.log
	$(call tb_check,$(1),$(3))
endef

test-top-litmus2-tso:
	$(call tb_litmus2,litmus2-tso,tso,tso,51)

test-top-litmus2-rrb:
	$(call tb_litmus2,litmus2-rrb,rrb,tso,52)

test-top-litmus2-rvwmo:
	$(call tb_litmus2,litmus2-rvwmo,rvwmo,rvwmo,53)

# ----------------------------------------------------------------------------
# Directed cases in TSO with the RRB
# ----------------------------------------------------------------------------

TB_TESTS_RRB_DIRECTED := top-dr19 top-rrb-snp-load top-rrb-pin7 top-rrb-dr5 top-rrb-full \
                         top-rrb-group-full top-rrb-atomic-parked top-rrb-flush-parked \
                         top-rrb-mode-change top-rrb-dr1 top-rrb-dr3 top-rrb-p5 top-rrb-p6 \
                         top-rrb-load-past

TB_TESTS += $(TB_TESTS_RRB_DIRECTED)
TESTS    += $(TB_TESTS_RRB_DIRECTED)

.PHONY: $(addprefix test-,$(TB_TESTS_RRB_DIRECTED))

# Two units each park a fill behind the other's store (DR-19)
test-top-dr19:
	$(call tb_run,dr19,$(TB_SOURCES),61,tso,+test=dr19)

test-top-rrb-snp-load:
	$(call tb_run,rrb-snp-load,$(TB_SOURCES),62,tso,+test=snp_load)

test-top-rrb-pin7:
	$(call tb_run,rrb-pin7,$(TB_SOURCES),63,tso,+test=pin7)

test-top-rrb-dr5:
	$(call tb_run,rrb-dr5,$(TB_SOURCES),64,tso,+test=dr5_pin7)

test-top-rrb-full:
	$(call tb_run,rrb-full,$(TB_SOURCES),65,tso,+test=rrb_full)

test-top-rrb-group-full:
	$(call tb_run,rrb-group-full,$(TB_SOURCES),66,tso,+test=group_full)

test-top-rrb-atomic-parked:
	$(call tb_run,rrb-atomic-parked,$(TB_SOURCES),67,tso,+test=atomic_parked)

test-top-rrb-flush-parked:
	$(call tb_run,rrb-flush-parked,$(TB_SOURCES),68,tso,+test=flush_parked)

test-top-rrb-mode-change:
	$(call tb_run,rrb-mode-change,$(TB_SOURCES),69,tso,+test=mode_change)

test-top-rrb-dr1:
	$(call tb_run,rrb-dr1,$(TB_SOURCES),70,tso,+test=sb_fences_full)

test-top-rrb-dr3:
	$(call tb_run,rrb-dr3,$(TB_SOURCES),71,tso,+test=snoop_drain)

test-top-rrb-p5:
	$(call tb_run,rrb-p5,$(TB_SOURCES),74,tso,+test=drain_join)

test-top-rrb-p6:
	$(call tb_run,rrb-p6,$(TB_SOURCES),72,tso,+test=released_drain)

test-top-rrb-load-past:
	$(call tb_run,rrb-load-past,$(TB_SOURCES),73,tso,+test=load_past_store)

# ----------------------------------------------------------------------------
# Release groups and pipe-model rules, default build
# ----------------------------------------------------------------------------

TB_TESTS_RRB_GROUPS := top-rrb-groups16 top-rrb-dr25 top-rrb-p3 top-rrb-p5-d1

TB_TESTS += $(TB_TESTS_RRB_GROUPS)
TESTS    += $(TB_TESTS_RRB_GROUPS)

.PHONY: $(addprefix test-,$(TB_TESTS_RRB_GROUPS))

test-top-rrb-groups16:
	$(call tb_run,rrb-groups16,$(TB_SOURCES),75,tso,+test=groups16)

test-top-rrb-dr25:
	$(call tb_run,rrb-dr25,$(TB_SOURCES),76,tso,+test=dr25)

test-top-rrb-p3:
	$(call tb_run,rrb-p3,$(TB_SOURCES),77,tso,+test=p3_cancel)

test-top-rrb-p5-d1:
	$(call tb_run,rrb-p5-d1,$(TB_SOURCES),78,tso,+test=drain_join_d1)

# ============================================================================
# Throughput, load-to-use and idle clock gating at the top level
# ============================================================================

TB_TESTS_FIG := top-fig-throughput top-fig-latency top-clock-gate

TB_TESTS += $(TB_TESTS_FIG)
TESTS    += $(TB_TESTS_FIG)

.PHONY: $(addprefix test-,$(TB_TESTS_FIG))

test-top-fig-throughput:
	$(call tb_run,fig-throughput,$(TB_SOURCES),44,tso,+test=fig_throughput)

test-top-fig-latency:
	$(call tb_run,fig-latency,$(TB_SOURCES),45,tso,+test=fig_latency)

# The same program and seed with gating on, with ENABLE bit 3 clear and with
# POWER bit 0 set. Port events and traces must be identical in all three.
TB_GATE_RUNS := on enable_off force_on

# $(call tb_gate_run,RUN): every run and comparison is made; a failure is
# recorded and reported at the end
# In the Verilator build each run keeps its own coverage data, and the run
# with gating on takes the name of the test.
tb_gate_sim = $(if $(TB_VLT),$(call vlt_exec,tb_grf_top,$(TB_VLT_DIR),46,$(TB_VLT)$(if $(filter on,$(1)),,.$(1))) \
                +units=2 +verilator+error+limit+$(TB_VLT_ERROR_LIMIT),$(call sim_run,tb_grf_top,$(TB_SOURCES),46))

define tb_gate_run
	$(call tb_gate_sim,$(1)) +test=clock_gate +gating=$(1) +log \
	  +trace=$(TB_BUILD)/clock-gate-$(1).trace > $(TB_BUILD)/clock-gate-$(1).log 2>&1 \
	  || echo "run $(1) failed" >> $(TB_BUILD)/clock-gate.failed
	grep -v '^log ' $(TB_BUILD)/clock-gate-$(1).log
	grep -E '^log (core|home) ' $(TB_BUILD)/clock-gate-$(1).log > $(TB_BUILD)/clock-gate-$(1).ports
	$(call tb_check,clock-gate-$(1),tso) || echo "trace $(1) failed" >> $(TB_BUILD)/clock-gate.failed

endef

TB_GATE_SAME = cmp $(TB_BUILD)/clock-gate-on.$(2) $(TB_BUILD)/clock-gate-$(1).$(2) \
               || echo "$(2) of $(1) differ" >> $(TB_BUILD)/clock-gate.failed

test-top-clock-gate:
	@mkdir -p $(TB_BUILD)
	rm -f $(TB_BUILD)/clock-gate.failed
	$(foreach run,$(TB_GATE_RUNS),$(call tb_gate_run,$(run)))
	$(call TB_GATE_SAME,enable_off,ports)
	$(call TB_GATE_SAME,force_on,ports)
	$(call TB_GATE_SAME,enable_off,trace)
	$(call TB_GATE_SAME,force_on,trace)
	@if [ -e $(TB_BUILD)/clock-gate.failed ]; then cat $(TB_BUILD)/clock-gate.failed; exit 1; fi

# ============================================================================
# Coherence progress and flush timing at the top level
# ============================================================================

TB_TESTS_PROGRESS := top-compack8 top-compack8-starved top-group-reopen top-flush-late

TB_TESTS += $(TB_TESTS_PROGRESS)
TESTS    += $(TB_TESTS_PROGRESS)

.PHONY: $(addprefix test-,$(TB_TESTS_PROGRESS))

# Every MSHR busy while snoop answers, parked ones among them, take the RSP
# and DAT credits that the home returns slowly. The starved run returns them
# so slowly that most cycles hold no credit.
test-top-compack8:
	$(call tb_run,compack8,$(TB_SOURCES),47,tso,+test=compack8)

test-top-compack8-starved:
	$(call tb_run,compack8-starved,$(TB_SOURCES),47,tso,+test=compack8 +slow_min=8 +slow_max=24)

# A release group that reopened after its entries were freed takes two
# entries again
test-top-group-reopen:
	$(call tb_run,group-reopen,$(TB_SOURCES),49,tso,+test=group_reopen)

# Flushes applied a cycle after the port: issues, retirements and results in
# the flush cycle and the next, a second flush, races with a load completion
# and a store commit, and a flush over a parked snoop
test-top-flush-late:
	$(call tb_run,flush-late,$(TB_SOURCES),48,tso,+test=flush_late)

# ============================================================================
# Parked answers against credit contention
# ============================================================================

# top-compack8 and top-compack8-starved at seeds 1 to 10, named
# top-compack8-sN and top-compack8-starved-sN
TB_CREDIT_SEEDS := 1 2 3 4 5 6 7 8 9 10

TB_TESTS_CREDIT := $(foreach seed,$(TB_CREDIT_SEEDS),top-compack8-s$(seed) top-compack8-starved-s$(seed)) \
                   top-release-credits top-parked-rsp-hold top-release-device top-release-fence \
                   top-release-amo top-release-sc

TB_TESTS += $(TB_TESTS_CREDIT)
TESTS    += $(TB_TESTS_CREDIT)

.PHONY: $(addprefix test-,$(TB_TESTS_CREDIT))

# Explicit targets, because a pattern such as test-top-compack8-s% would
# also match the Verilator twins with a shorter stem than test-top-%-vlt.
define tb_credit_seed
test-top-compack8-s$(1):
	$$(call tb_run,compack8-s$(1),$$(TB_SOURCES),$(1),tso,+test=compack8)

test-top-compack8-starved-s$(1):
	$$(call tb_run,compack8-starved-s$(1),$$(TB_SOURCES),$(1),tso,+test=compack8 +slow_min=8 +slow_max=24)
endef

$(foreach seed,$(TB_CREDIT_SEEDS),$(eval $(call tb_credit_seed,$(seed))))

# RSP-out and DAT-out credits held back while CompAcks and plain snoop
# answers take them and a write releases a group of two dirty parked snoops
test-top-release-credits:
	$(call tb_run,release-credits,$(TB_SOURCES),50,tso,+test=release_credits)

# RSP-out credits held back by the home while a group is parked and
# CompAcks and plain snoop answers wait for them
test-top-parked-rsp-hold:
	$(call tb_run,parked-rsp-hold,$(TB_SOURCES),51,tso,+test=parked_rsp_hold)

# A group of two parked snoops released by a device store, or by a fence
# behind one, taken while the home keeps RSP-out credits back, seven rounds
test-top-release-device:
	$(call tb_run,release-device,$(TB_SOURCES),81,tso,+test=release_device)

test-top-release-fence:
	$(call tb_run,release-fence,$(TB_SOURCES),82,tso,+test=release_fence)

# No entry behind an incomplete AMO or SC, and snoops of the loads' lines
# answered at once
test-top-release-amo:
	$(call tb_run,release-amo,$(TB_SOURCES),83,tso,+test=release_amo)

test-top-release-sc:
	$(call tb_run,release-sc,$(TB_SOURCES),84,tso,+test=release_sc)

# ============================================================================
# Fences between device and memory accesses
# ============================================================================

# Each test runs in one mode, 16 iterations on fresh lines: the narrow fence
# or IORW,IORW, the device dword above or below every cacheable page, and y
# in no cache, read, shared or dirty
TB_TESTS_FENCE := top-fence-device-r top-fence-device-r-rrb top-fence-device-r-wmo \
                  top-fence-device-w top-fence-device-w-rrb top-fence-device-w-wmo \
                  top-fence-device-i top-fence-device-i-rrb top-fence-device-i-wmo

TB_TESTS += $(TB_TESTS_FENCE)
TESTS    += $(TB_TESTS_FENCE)

.PHONY: $(addprefix test-,$(TB_TESTS_FENCE))

# FENCE O,R behind a device store that the device takes only once another
# unit's store of y has reached the home
test-top-fence-device-r:
	$(call tb_run,fence-device-r,$(TB_SOURCES),91,tso,+test=fence_device_r +mode=tso)

test-top-fence-device-r-rrb:
	$(call tb_run,fence-device-r-rrb,$(TB_SOURCES),92,tso,+test=fence_device_r +mode=rrb)

test-top-fence-device-r-wmo:
	$(call tb_run,fence-device-r-wmo,$(TB_SOURCES),93,rvwmo,+test=fence_device_r +mode=rvwmo)

# FENCE O,W behind a held device store, y read by the other unit meanwhile
test-top-fence-device-w:
	$(call tb_run,fence-device-w,$(TB_SOURCES),94,tso,+test=fence_device_w +mode=tso)

test-top-fence-device-w-rrb:
	$(call tb_run,fence-device-w-rrb,$(TB_SOURCES),95,tso,+test=fence_device_w +mode=rrb)

test-top-fence-device-w-wmo:
	$(call tb_run,fence-device-w-wmo,$(TB_SOURCES),96,rvwmo,+test=fence_device_w +mode=rvwmo)

# FENCE I,R behind a device load held as FENCE O,R holds the device store
test-top-fence-device-i:
	$(call tb_run,fence-device-i,$(TB_SOURCES),97,tso,+test=fence_device_i +mode=tso)

test-top-fence-device-i-rrb:
	$(call tb_run,fence-device-i-rrb,$(TB_SOURCES),98,tso,+test=fence_device_i +mode=rrb)

test-top-fence-device-i-wmo:
	$(call tb_run,fence-device-i-wmo,$(TB_SOURCES),99,rvwmo,+test=fence_device_i +mode=rvwmo)

# ============================================================================
# Snoops against WriteBacks that wait for a REQ credit
# ============================================================================

TB_TESTS_WB := top-wb-snoop-late-credit top-wb-snoop-late-credit-rrb top-wb-snoop-late-credit-wmo

TB_TESTS += $(TB_TESTS_WB)
TESTS    += $(TB_TESTS_WB)

.PHONY: $(addprefix test-,$(TB_TESTS_WB))

# Fourteen lines of one set, loaded and stored by unit 0 and loaded by unit 1,
# REQ credits returned 1 to 40 cycles late, and home snoops of the lines that
# unit 0 owns at the home. Memory must end with the last value stored.
test-top-wb-snoop-late-credit:
	$(call tb_run,wb-snoop-late-credit,$(TB_SOURCES),91,tso,+test=wb_snoop_late_credit +mode=tso +ops=1500)

test-top-wb-snoop-late-credit-rrb:
	$(call tb_run,wb-snoop-late-credit-rrb,$(TB_SOURCES),92,tso,+test=wb_snoop_late_credit +mode=rrb +ops=1500)

test-top-wb-snoop-late-credit-wmo:
	$(call tb_run,wb-snoop-late-credit-wmo,$(TB_SOURCES),93,rvwmo,+test=wb_snoop_late_credit +mode=rvwmo +ops=4000)

# ============================================================================
# Flushed device loads and release groups of one set
# ============================================================================

TB_TESTS_FLUSH := top-flush-device top-flush-device-wmo top-flush-device-rrb \
                  top-flush-device-random top-flush-device-random-rrb \
                  top-release-groups top-release-groups-slow

TB_TESTS += $(TB_TESTS_FLUSH)
TESTS    += $(TB_TESTS_FLUSH)

.PHONY: $(addprefix test-,$(TB_TESTS_FLUSH))

# A device load flushed before its read is on the bus, and with its R beat
# from F-1 to F+3, each followed by a new op with its ROB tag and LQ index
test-top-flush-device:
	$(call tb_run,flush-device,$(TB_SOURCES),91,tso,+test=flush_device +mode=tso)

test-top-flush-device-wmo:
	$(call tb_run,flush-device-wmo,$(TB_SOURCES),92,rvwmo,+test=flush_device +mode=rvwmo)

test-top-flush-device-rrb:
	$(call tb_run,flush-device-rrb,$(TB_SOURCES),93,tso,+test=flush_device +mode=rrb)

# Random runs whose core flushes at issued device loads at the ROB head
test-top-flush-device-random:
	$(call tb_run,flush-device-random,$(TB_SOURCES),94,tso,+test=flush_device_random \
	  +ops=$(TB_OPS) +flush=20 +recall=20)

test-top-flush-device-random-rrb:
	$(call tb_run,flush-device-random-rrb,$(TB_SOURCES),95,tso,+test=flush_device_random +mode=rrb \
	  +ops=$(TB_OPS) +flush=20 +recall=20)

# Stores to every way of one set and to three boundary lines behind a store
# whose fill the home holds, a SnpShared of every line of the set, eight
# timings. Three more rounds load a ninth line of the set, which must
# complete before the held fill is let go, the last with stores below the
# held line. Three short rounds split the release of one group. The slow run
# returns RSP and DAT credits 20 to 80 cycles after each flit.
test-top-release-groups:
	$(call tb_run,release-groups,$(TB_SOURCES),85,tso,+test=release_groups)

test-top-release-groups-slow:
	$(call tb_run,release-groups-slow,$(TB_SOURCES),86,tso,+test=release_groups +slow_min=20 +slow_max=80)
