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

$(eval $(call vlt_unit,lq_vlt,tb_grf_lq,$(LQ_SOURCES),$(LQ_BUILD)/vlt))

test-lq_vlt: $(LQ_BUILD)/vlt/Vtb_grf_lq
	$(call vlt_exec,tb_grf_lq,$(LQ_BUILD)/vlt,1,lq_vlt.1)
	$(call vlt_exec,tb_grf_lq,$(LQ_BUILD)/vlt,2,lq_vlt.2)
