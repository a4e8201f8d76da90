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

$(eval $(call vlt_unit,sb_vlt,tb_grf_sb,$(SB_SOURCES),$(SB_BUILD)/vlt))

test-sb_vlt: $(SB_BUILD)/vlt/Vtb_grf_sb
	$(call vlt_exec,tb_grf_sb,$(SB_BUILD)/vlt,1,sb_vlt.1)
	$(call vlt_exec,tb_grf_sb,$(SB_BUILD)/vlt,2,sb_vlt.2)
