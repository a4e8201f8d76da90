# ============================================================================
# unit.mk : grf_coh unit test in the simulator and in Verilator
# ============================================================================

COH_BUILD   := $(BUILD)/coh
COH_SOURCES := -f dv/unit/coh/tb.f

TESTS += coh coh_vlt

.PHONY: test-coh test-coh_vlt

test-coh:
	$(call sim_run,tb_grf_coh,$(COH_SOURCES),1)
	$(call sim_run,tb_grf_coh,$(COH_SOURCES),2)

$(eval $(call vlt_unit,coh_vlt,tb_grf_coh,$(COH_SOURCES),$(COH_BUILD)/vlt))

test-coh_vlt: $(COH_BUILD)/vlt/Vtb_grf_coh
	$(call vlt_exec,tb_grf_coh,$(COH_BUILD)/vlt,1,coh_vlt.1)
	$(call vlt_exec,tb_grf_coh,$(COH_BUILD)/vlt,2,coh_vlt.2)
