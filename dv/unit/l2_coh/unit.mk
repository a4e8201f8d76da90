# ============================================================================
# unit.mk : grf_l2_coh unit test in the simulator and in Verilator
# ============================================================================

L2_COH_BUILD   := $(BUILD)/l2_coh
L2_COH_SOURCES := -f dv/unit/l2_coh/tb.f

TESTS += l2_coh l2_coh_vlt

.PHONY: test-l2_coh test-l2_coh_vlt

test-l2_coh:
	$(call sim_run,tb_grf_l2_coh,$(L2_COH_SOURCES),1)
	$(call sim_run,tb_grf_l2_coh,$(L2_COH_SOURCES),2)

$(eval $(call vlt_unit,l2_coh_vlt,tb_grf_l2_coh,$(L2_COH_SOURCES),$(L2_COH_BUILD)/vlt))

test-l2_coh_vlt: $(L2_COH_BUILD)/vlt/Vtb_grf_l2_coh
	$(call vlt_exec,tb_grf_l2_coh,$(L2_COH_BUILD)/vlt,1,l2_coh_vlt.1)
	$(call vlt_exec,tb_grf_l2_coh,$(L2_COH_BUILD)/vlt,2,l2_coh_vlt.2)
