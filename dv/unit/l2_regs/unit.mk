# ============================================================================
# unit.mk : grf_l2_regs unit test in the simulator and in Verilator
# ============================================================================

L2_REGS_BUILD   := $(BUILD)/l2_regs
L2_REGS_SOURCES := -f dv/unit/l2_regs/tb.f

TESTS += l2_regs l2_regs_vlt

.PHONY: test-l2_regs test-l2_regs_vlt

test-l2_regs:
	$(call sim_run,tb_grf_l2_regs,$(L2_REGS_SOURCES),1)
	$(call sim_run,tb_grf_l2_regs,$(L2_REGS_SOURCES),2)

$(eval $(call vlt_unit,l2_regs_vlt,tb_grf_l2_regs,$(L2_REGS_SOURCES),$(L2_REGS_BUILD)/vlt))

test-l2_regs_vlt: $(L2_REGS_BUILD)/vlt/Vtb_grf_l2_regs
	$(call vlt_exec,tb_grf_l2_regs,$(L2_REGS_BUILD)/vlt,1,l2_regs_vlt.1)
	$(call vlt_exec,tb_grf_l2_regs,$(L2_REGS_BUILD)/vlt,2,l2_regs_vlt.2)
