# ============================================================================
# unit.mk : grf_lq unit test in the simulator and in Verilator
# ============================================================================

LQ_BUILD   := $(BUILD)/lq
LQ_SOURCES := -f dv/unit/lq/tb.f

TESTS += lq lq_vlt

.PHONY: test-lq test-lq_vlt

test-lq:
	$(call sim_run,tb_grf_lq,$(LQ_SOURCES),1)
	$(call sim_run,tb_grf_lq,$(LQ_SOURCES),2)

test-lq_vlt:
	$(call vlt_run,tb_grf_lq,$(LQ_SOURCES),$(LQ_BUILD)/vlt,1)
	$(LQ_BUILD)/vlt/Vtb_grf_lq +verilator+rand+reset+2 +verilator+seed+2 +seed=2
