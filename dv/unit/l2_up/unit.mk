# ============================================================================
# unit.mk : grf_l2_up unit test in the simulator and in Verilator
# ============================================================================

L2_UP_BUILD   := $(BUILD)/l2_up
L2_UP_SOURCES := -f dv/unit/l2_up/tb.f

TESTS += l2_up l2_up_vlt

.PHONY: test-l2_up test-l2_up_vlt

test-l2_up:
	$(call sim_run,tb_grf_l2_up,$(L2_UP_SOURCES),1)
	$(call sim_run,tb_grf_l2_up,$(L2_UP_SOURCES),2)

$(eval $(call vlt_unit,l2_up_vlt,tb_grf_l2_up,$(L2_UP_SOURCES),$(L2_UP_BUILD)/vlt))

test-l2_up_vlt: $(L2_UP_BUILD)/vlt/Vtb_grf_l2_up
	$(call vlt_exec,tb_grf_l2_up,$(L2_UP_BUILD)/vlt,1,l2_up_vlt.1)
	$(call vlt_exec,tb_grf_l2_up,$(L2_UP_BUILD)/vlt,2,l2_up_vlt.2)
