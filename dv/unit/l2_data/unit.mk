# ============================================================================
# unit.mk : grf_l2_data unit test in the simulator and in Verilator
# ============================================================================

L2_DATA_BUILD   := $(BUILD)/l2_data
L2_DATA_SOURCES := -f dv/unit/l2_data/tb.f $(MACRO_MODELS)

TESTS += l2_data l2_data_vlt

.PHONY: test-l2_data test-l2_data_vlt

test-l2_data:
	$(call sim_run,tb_grf_l2_data,$(L2_DATA_SOURCES),1)
	$(call sim_run,tb_grf_l2_data,$(L2_DATA_SOURCES),2)

$(eval $(call vlt_unit,l2_data_vlt,tb_grf_l2_data,$(L2_DATA_SOURCES),$(L2_DATA_BUILD)/vlt))

test-l2_data_vlt: $(L2_DATA_BUILD)/vlt/Vtb_grf_l2_data
	$(call vlt_exec,tb_grf_l2_data,$(L2_DATA_BUILD)/vlt,1,l2_data_vlt.1)
	$(call vlt_exec,tb_grf_l2_data,$(L2_DATA_BUILD)/vlt,2,l2_data_vlt.2)
