# ============================================================================
# unit.mk : directed sanity run of grf_l2_top
# ============================================================================

L2_TOP_BUILD   := $(BUILD)/l2_top
L2_TOP_SOURCES := -f dv/unit/l2_top/tb.f

TESTS += l2_top l2_top_vlt

.PHONY: test-l2_top test-l2_top_vlt

test-l2_top:
	$(call sim_run,tb_grf_l2_top,$(L2_TOP_SOURCES),1)

$(eval $(call vlt_unit,l2_top_vlt,tb_grf_l2_top,$(L2_TOP_SOURCES),$(L2_TOP_BUILD)/vlt))

test-l2_top_vlt: $(L2_TOP_BUILD)/vlt/Vtb_grf_l2_top
	$(call vlt_exec,tb_grf_l2_top,$(L2_TOP_BUILD)/vlt,1,l2_top_vlt.1)
