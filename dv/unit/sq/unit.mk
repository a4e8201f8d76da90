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

test-sq_vlt:
	$(call vlt_run,tb_grf_sq,$(SQ_SOURCES),$(SQ_BUILD)/vlt,1)
	$(SQ_BUILD)/vlt/Vtb_grf_sq +verilator+rand+reset+2 +verilator+seed+2 +seed=2
