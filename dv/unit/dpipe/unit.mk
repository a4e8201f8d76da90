# ============================================================================
# unit.mk : grf_dpipe unit test in the simulator and in Verilator
# ============================================================================

DPIPE_BUILD   := $(BUILD)/dpipe
DPIPE_SOURCES := -f dv/unit/dpipe/tb.f

TESTS += dpipe dpipe_vlt

.PHONY: test-dpipe test-dpipe_vlt

test-dpipe:
	$(call sim_run,tb_grf_dpipe,$(DPIPE_SOURCES),1)
	$(call sim_run,tb_grf_dpipe,$(DPIPE_SOURCES),2)

$(eval $(call vlt_unit,dpipe_vlt,tb_grf_dpipe,$(DPIPE_SOURCES),$(DPIPE_BUILD)/vlt))

test-dpipe_vlt: $(DPIPE_BUILD)/vlt/Vtb_grf_dpipe
	$(call vlt_exec,tb_grf_dpipe,$(DPIPE_BUILD)/vlt,1,dpipe_vlt.1)
	$(call vlt_exec,tb_grf_dpipe,$(DPIPE_BUILD)/vlt,2,dpipe_vlt.2)
