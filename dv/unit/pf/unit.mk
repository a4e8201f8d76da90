# ============================================================================
# unit.mk : grf_pf unit test in the simulator and in Verilator
# ============================================================================

PF_BUILD   := $(BUILD)/pf
PF_SOURCES := -f dv/unit/pf/tb.f

TESTS += pf pf_vlt

.PHONY: test-pf test-pf_vlt

test-pf:
	$(call sim_run,tb_grf_pf,$(PF_SOURCES),1)
	$(call sim_run,tb_grf_pf,$(PF_SOURCES),2)

$(eval $(call vlt_unit,pf_vlt,tb_grf_pf,$(PF_SOURCES),$(PF_BUILD)/vlt))

test-pf_vlt: $(PF_BUILD)/vlt/Vtb_grf_pf
	$(call vlt_exec,tb_grf_pf,$(PF_BUILD)/vlt,1,pf_vlt.1)
	$(call vlt_exec,tb_grf_pf,$(PF_BUILD)/vlt,2,pf_vlt.2)
