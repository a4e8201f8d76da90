# ============================================================================
# unit.mk : grf_regs unit test in the simulator and in Verilator
# ============================================================================

REGS_BUILD   := $(BUILD)/regs
REGS_SOURCES := -f dv/unit/regs/tb.f

TESTS += regs regs_vlt

.PHONY: test-regs test-regs_vlt

test-regs:
	$(call sim_run,tb_grf_regs,$(REGS_SOURCES),1)
	$(call sim_run,tb_grf_regs,$(REGS_SOURCES),2)

$(eval $(call vlt_unit,regs_vlt,tb_grf_regs,$(REGS_SOURCES),$(REGS_BUILD)/vlt))

test-regs_vlt: $(REGS_BUILD)/vlt/Vtb_grf_regs
	$(call vlt_exec,tb_grf_regs,$(REGS_BUILD)/vlt,1,regs_vlt.1)
	$(call vlt_exec,tb_grf_regs,$(REGS_BUILD)/vlt,2,regs_vlt.2)
