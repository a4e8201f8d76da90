# ============================================================================
# unit.mk : grf_sb unit test in the simulator and in Verilator
# ============================================================================

SB_BUILD   := $(BUILD)/sb
SB_SOURCES := -f dv/unit/sb/tb.f

TESTS += sb sb_vlt

.PHONY: test-sb test-sb_vlt

test-sb:
	$(call sim_run,tb_grf_sb,$(SB_SOURCES),1)
	$(call sim_run,tb_grf_sb,$(SB_SOURCES),2)

test-sb_vlt:
	$(call vlt_run,tb_grf_sb,$(SB_SOURCES),$(SB_BUILD)/vlt,1)
	$(SB_BUILD)/vlt/Vtb_grf_sb +verilator+rand+reset+2 +verilator+seed+2 +seed=2
