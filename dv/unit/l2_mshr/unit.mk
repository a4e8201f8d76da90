# ============================================================================
# unit.mk : grf_l2_mshr unit test in the simulator and in Verilator
# ============================================================================

L2_MSHR_BUILD   := $(BUILD)/l2_mshr
L2_MSHR_SOURCES := -f dv/unit/l2_mshr/tb.f

TESTS += l2_mshr l2_mshr_vlt

.PHONY: test-l2_mshr test-l2_mshr_vlt

test-l2_mshr:
	$(call sim_run,tb_grf_l2_mshr,$(L2_MSHR_SOURCES),1)
	$(call sim_run,tb_grf_l2_mshr,$(L2_MSHR_SOURCES),2)

$(eval $(call vlt_unit,l2_mshr_vlt,tb_grf_l2_mshr,$(L2_MSHR_SOURCES),$(L2_MSHR_BUILD)/vlt))

test-l2_mshr_vlt: $(L2_MSHR_BUILD)/vlt/Vtb_grf_l2_mshr
	$(call vlt_exec,tb_grf_l2_mshr,$(L2_MSHR_BUILD)/vlt,1,l2_mshr_vlt.1)
	$(call vlt_exec,tb_grf_l2_mshr,$(L2_MSHR_BUILD)/vlt,2,l2_mshr_vlt.2)
