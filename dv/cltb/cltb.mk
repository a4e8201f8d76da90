# ============================================================================
# cltb.mk
# Cluster tests of configuration 1
# ============================================================================

CL_BUILD    := $(BUILD)/cltb
CL_RTL      ?= rtl/cluster.f
CL_LIST     ?= dv/cltb/tb.f
CL_SOURCES   = $(MACRO_MODELS) -f $(CL_RTL) -f $(CL_LIST)
CL_SOURCES4  = +define+TB_NCORES=4 $(CL_SOURCES)
CL_LITMUS2   = $(shell $(TB_LIT) select --max-cores 2 $(TB_LITMUS))

CL_TESTS := cl-litmus-tso cl-litmus-rrb cl-litmus-rvwmo \
            cl-litmus2-tso cl-litmus2-rrb cl-litmus2-rvwmo \
            cl-smoke cl-random2 cl-random4 cl-random4-wmo cl-random-set \
            cl-reset cl-fill-err cl-fill-err-rrb cl-fill-err-wmo cl-backpressure cl-regs \
            cl-ent-refuse cl-rrb-snp-load cl-rrb-pin7 cl-pin7 cl-rrb-full \
            cl-rrb-atomic-parked cl-rrb-flush-parked \
            cl-dr32 cl-dr33 cl-dr34-lr cl-dr34-credits cl-dr35 \
            cl-entry-request-after-refill cl-snoop-after-free-and-writeback \
            cl-evict-during-entry-request cl-marked-snoop-before-grant \
            cl-marked-answer-in-writeback \
            cl-fig-store cl-fig-lock cl-fig-l2hit cl-fig-wayreads

CL_VLT_TESTS := $(addsuffix -vlt,$(CL_TESTS))

# grf_cluster is not in the tree, so these tests are not in TESTS and run
# only when named.

.PHONY: $(addprefix test-,$(CL_TESTS) $(CL_VLT_TESTS)) cltb-lint cltb-build

cl_need_rtl = test -f $(CL_RTL) || { echo "cltb: $(CL_RTL) not found, grf_cluster cannot be built"; exit 1; }

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

# A run in the Verilator build when CL_VLT names it, else in the simulator.
# The Verilator build holds four clusters, and UNITS of them take part.
# $(call cl_sim,SOURCES,SEED,UNITS)
CL_VLT ?=
cl_sim = $(if $(CL_VLT),$(call vlt_exec,tb_grf_cluster,$(CL_VLT_DIR),$(2),$(CL_VLT)) \
           +verilator+error+limit+$(TB_VLT_ERROR_LIMIT),$(call sim_run,tb_grf_cluster,$(1),$(2))) +units=$(3)

# $(call cl_check,NAME,MODEL): the trace of run NAME has a legal global order
cl_check = $(TB_REF) check $(CL_BUILD)/$(1).trace --model $(2)

# $(call cl_run,NAME,SOURCES,SEED,UNITS,MODEL,PLUSARGS)
define cl_run
	@$(cl_need_rtl)
	@mkdir -p $(CL_BUILD)
	$(call cl_sim,$(2),$(3),$(4)) $(6) +trace=$(CL_BUILD)/$(1).trace
	$(call cl_check,$(1),$(5))
endef

# Litmus values repeat, so every iteration leaves its own trace.
# $(call cl_litmus,NAME,MODE,MODEL,SEED,SOURCES,UNITS,FILES)
define cl_litmus
	@$(cl_need_rtl)
	@mkdir -p $(CL_BUILD)
	rm -f $(CL_BUILD)/$(1).trace.*
	$(TB_LIT) pack $(CL_BUILD)/$(1).prog $(7)
	$(call cl_sim,$(5),$(4),$(6)) +test=litmus +mode=$(2) +iters=$(TB_ITERS) \
	  +prefix_stores=20 +prog=$(CL_BUILD)/$(1).prog +outcomes=$(CL_BUILD)/$(1).out \
	  +trace=$(CL_BUILD)/$(1).trace
	$(TB_LIT) judge $(CL_BUILD)/$(1).out --model $(3) $(7)
	$(TB_LIT) traces --model $(3) $(CL_BUILD)/$(1).trace.* > $(CL_BUILD)/$(1).traces.log \
	  || { tail -n 20 $(CL_BUILD)/$(1).traces.log; exit 1; }
	tail -n 1 $(CL_BUILD)/$(1).traces.log
	$(call cl_check,$(1),$(3))
endef

# ----------------------------------------------------------------------------
# Litmus tests on four and two clusters, random home latencies
# ----------------------------------------------------------------------------

test-cl-litmus-tso:
	$(call cl_litmus,litmus-tso,tso,tso,201,$(CL_SOURCES4),4,$(TB_LITMUS))

test-cl-litmus-rrb:
	$(call cl_litmus,litmus-rrb,rrb,tso,202,$(CL_SOURCES4),4,$(TB_LITMUS))

test-cl-litmus-rvwmo:
	$(call cl_litmus,litmus-rvwmo,rvwmo,rvwmo,203,$(CL_SOURCES4),4,$(TB_LITMUS))

test-cl-litmus2-tso:
	$(call cl_litmus,litmus2-tso,tso,tso,204,$(CL_SOURCES),2,$(CL_LITMUS2))

test-cl-litmus2-rrb:
	$(call cl_litmus,litmus2-rrb,rrb,tso,205,$(CL_SOURCES),2,$(CL_LITMUS2))

test-cl-litmus2-rvwmo:
	$(call cl_litmus,litmus2-rvwmo,rvwmo,rvwmo,206,$(CL_SOURCES),2,$(CL_LITMUS2))

# ----------------------------------------------------------------------------
# Random runs
# ----------------------------------------------------------------------------

# Every line in one L1 set and two L2 sets, so that the L2 evicts and
# recalls
test-cl-smoke:
	$(call cl_run,smoke,$(CL_SOURCES),211,1,tso,+test=random +ops=800 +same_set +l2_colors=2)

test-cl-random2:
	$(call cl_run,random2,$(CL_SOURCES),212,2,tso,+test=random +ops=$(TB_OPS) +devices +flush=20 +recall=20)

test-cl-random4:
	$(call cl_run,random4,$(CL_SOURCES4),213,4,tso,+test=random +ops=$(TB_OPS) +switch=tso +flush=10 +recall=10)

test-cl-random4-wmo:
	$(call cl_run,random4-wmo,$(CL_SOURCES4),214,4,rvwmo,+test=random +mode=rvwmo +ops=$(TB_OPS) +switch=all +devices)

# Every line in one L2 set, so that L2 ways are pinned and victims recalled
# under parked requests
test-cl-random-set:
	$(call cl_run,random-set,$(CL_SOURCES),215,2,tso,+test=random +mode=rrb +same_set +l2_colors=1 +ops=$(TB_OPS) +recall=20)

# ----------------------------------------------------------------------------
# Reset, errors, backpressure and registers
# ----------------------------------------------------------------------------

test-cl-reset:
	$(call cl_run,reset,$(CL_SOURCES),221,2,tso,+test=cl_reset)

test-cl-fill-err:
	$(call cl_run,fill-err,$(CL_SOURCES),222,2,tso,+test=cl_fill_err +mode=tso)

test-cl-fill-err-rrb:
	$(call cl_run,fill-err-rrb,$(CL_SOURCES),223,2,tso,+test=cl_fill_err +mode=rrb)

test-cl-fill-err-wmo:
	$(call cl_run,fill-err-wmo,$(CL_SOURCES),224,2,rvwmo,+test=cl_fill_err +mode=rvwmo)

test-cl-backpressure:
	$(call cl_run,backpressure,$(CL_SOURCES),225,2,tso,+test=backpressure +ops=3000 +flush=10)

test-cl-regs:
	$(call cl_run,regs,$(CL_SOURCES),226,1,tso,+test=cl_regs)

test-cl-ent-refuse:
	$(call cl_run,ent-refuse,$(CL_SOURCES),227,1,tso,+test=cl_ent_refuse)

# ----------------------------------------------------------------------------
# Request reorder buffer in configuration 1
# ----------------------------------------------------------------------------

test-cl-rrb-snp-load:
	$(call cl_run,rrb-snp-load,$(CL_SOURCES),231,2,tso,+test=snp_load)

test-cl-rrb-pin7:
	$(call cl_run,rrb-pin7,$(CL_SOURCES),232,2,tso,+test=pin7)

test-cl-pin7:
	$(call cl_run,pin7,$(CL_SOURCES),233,2,tso,+test=cl_pin7)

test-cl-rrb-full:
	$(call cl_run,rrb-full,$(CL_SOURCES),234,2,tso,+test=rrb_full)

test-cl-rrb-atomic-parked:
	$(call cl_run,rrb-atomic-parked,$(CL_SOURCES),235,2,tso,+test=atomic_parked)

test-cl-rrb-flush-parked:
	$(call cl_run,rrb-flush-parked,$(CL_SOURCES),236,2,tso,+test=flush_parked)

# ----------------------------------------------------------------------------
# Design review findings on the private L2 and rules of the cluster model
# ----------------------------------------------------------------------------

test-cl-dr32:
	$(call cl_run,dr32,$(CL_SOURCES),241,2,tso,+test=cl_dr32)

test-cl-dr33:
	$(call cl_run,dr33,$(CL_SOURCES),242,2,tso,+test=cl_dr33)

test-cl-dr34-lr:
	$(call cl_run,dr34-lr,$(CL_SOURCES),243,2,tso,+test=cl_dr34_lr)

test-cl-dr34-credits:
	$(call cl_run,dr34-credits,$(CL_SOURCES),244,2,tso,+test=cl_dr34_credits)

test-cl-dr35:
	$(call cl_run,dr35,$(CL_SOURCES),245,2,tso,+test=cl_dr35)

test-cl-entry-request-after-refill:
	$(call cl_run,entry-request-after-refill,$(CL_SOURCES),251,2,tso,+test=entry_request_after_refill)

test-cl-snoop-after-free-and-writeback:
	$(call cl_run,snoop-after-free-and-writeback,$(CL_SOURCES),252,2,tso,+test=snoop_after_free_and_writeback)

test-cl-evict-during-entry-request:
	$(call cl_run,evict-during-entry-request,$(CL_SOURCES),253,2,tso,+test=evict_during_entry_request)

test-cl-marked-snoop-before-grant:
	$(call cl_run,marked-snoop-before-grant,$(CL_SOURCES),254,2,tso,+test=marked_snoop_before_grant)

test-cl-marked-answer-in-writeback:
	$(call cl_run,marked-answer-in-writeback,$(CL_SOURCES),255,2,tso,+test=marked_answer_in_writeback)

# ----------------------------------------------------------------------------
# Figures; each prints FIGURE and TARGET lines
# ----------------------------------------------------------------------------

test-cl-fig-store:
	$(call cl_run,fig-store,$(CL_SOURCES),261,2,tso,+test=fig_store)

test-cl-fig-lock:
	$(call cl_run,fig-lock,$(CL_SOURCES4),262,4,tso,+test=fig_lock)

test-cl-fig-l2hit:
	$(call cl_run,fig-l2hit,$(CL_SOURCES),263,1,tso,+test=cl_fig_l2hit)

test-cl-fig-wayreads:
	$(call cl_run,fig-wayreads,$(CL_SOURCES),264,1,tso,+test=cl_fig_wayreads)

# ----------------------------------------------------------------------------
# Compile checks
# ----------------------------------------------------------------------------

# Compiles the testbench and its checkers against CL_RTL with slang, with
# two and with four clusters, and elaborates it in the simulator
cltb-lint:
	@$(cl_need_rtl)
	for clusters in 2 4; do \
	  slang -Wextra -Wno-shadow-value --allow-hierarchical-const --quiet --top tb_grf_cluster \
	    -D TB_NCORES=$$clusters $(addprefix -I ,$(INCLUDE_DIRS)) $(addprefix -v ,$(MACRO_MODELS)) \
	    -f $(CL_RTL) -f $(CL_LIST) || exit 1; \
	done

cltb-build:
	@$(cl_need_rtl)
	$(call sim_build,tb_grf_cluster,$(CL_SOURCES))
	$(call sim_build,tb_grf_cluster,$(CL_SOURCES4))

# ----------------------------------------------------------------------------
# Verilator build, shared by every run
# ----------------------------------------------------------------------------

CL_VLT_DIR  := $(BUILD)/vlt/tb_grf_cluster
CL_VLT_EXE  := $(CL_VLT_DIR)/Vtb_grf_cluster
CL_VLT_DEPS  = $(wildcard rtl/*.f rtl/*/*.v rtl/*.v rtl/include/*.vh dv/sva/*.sv dv/tb/*.sv dv/tb/*.svh \
                 dv/l2tb/*.sv dv/cltb/*.sv dv/cltb/*.svh) $(MACRO_MODELS) $(CL_LIST)

$(CL_VLT_EXE): $(CL_VLT_DEPS)
	@$(cl_need_rtl)
	$(call vlt_build,tb_grf_cluster,$(CL_SOURCES4),$(CL_VLT_DIR))
	@touch $@

# test-NAME-vlt runs test-NAME in that build with its own trace folder. A
# failed assertion does not stop a Verilator run, so the log is searched
# for errors.
$(addprefix test-,$(CL_VLT_TESTS)): test-%-vlt:
	@mkdir -p $(BUILD)/vlt
	flock $(BUILD)/vlt/tb_grf_cluster.lock $(MAKE) --no-print-directory $(CL_VLT_EXE)
	$(MAKE) --no-print-directory test-$* CL_VLT=$*-vlt CL_BUILD=$(BUILD)/vlt/$* 2>&1 | tee $(BUILD)/vlt/$*.log
	@test -s $(COV_DATA)/$*-vlt.dat || { echo "cltb: test-$* left no Verilator data"; exit 1; }
	@if grep -q '%Error' $(BUILD)/vlt/$*.log; then \
	  echo "cltb: $$(grep -c '%Error' $(BUILD)/vlt/$*.log) errors in test-$*-vlt"; exit 1; fi
