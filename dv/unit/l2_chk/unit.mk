# ============================================================================
# unit.mk : grf_l2_chk with grf_l2_pipe in the simulator and in Verilator
# ============================================================================

L2_CHK_BUILD   := $(BUILD)/l2_chk
L2_CHK_SOURCES := -f dv/unit/l2_chk/tb.f

TESTS += l2_chk l2_chk_vlt

.PHONY: test-l2_chk test-l2_chk_vlt

test-l2_chk:
	$(call sim_run,tb_grf_l2_chk,$(L2_CHK_SOURCES),1)
	$(call sim_run,tb_grf_l2_chk,$(L2_CHK_SOURCES),2)

$(eval $(call vlt_unit,l2_chk_vlt,tb_grf_l2_chk,$(L2_CHK_SOURCES),$(L2_CHK_BUILD)/vlt))

test-l2_chk_vlt: $(L2_CHK_BUILD)/vlt/Vtb_grf_l2_chk
	$(call vlt_exec,tb_grf_l2_chk,$(L2_CHK_BUILD)/vlt,1,l2_chk_vlt.1)
	$(call vlt_exec,tb_grf_l2_chk,$(L2_CHK_BUILD)/vlt,2,l2_chk_vlt.2)
