# ============================================================================
# unit.mk : grf_sq unit test in the simulator and in Verilator
# ============================================================================

SQ_BUILD   := $(BUILD)/sq
SQ_SOURCES := -f dv/unit/sq/tb.f

TESTS += sq sq_vlt

.PHONY: test-sq test-sq_vlt

test-sq:
	$(call sim_run,tb_grf_sq,$(SQ_SOURCES),1)
	$(call sim_run,tb_grf_sq,$(SQ_SOURCES),2)

$(eval $(call vlt_unit,sq_vlt,tb_grf_sq,$(SQ_SOURCES),$(SQ_BUILD)/vlt))

test-sq_vlt: $(SQ_BUILD)/vlt/Vtb_grf_sq
	$(call vlt_exec,tb_grf_sq,$(SQ_BUILD)/vlt,1,sq_vlt.1)
	$(call vlt_exec,tb_grf_sq,$(SQ_BUILD)/vlt,2,sq_vlt.2)
