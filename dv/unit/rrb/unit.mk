# ============================================================================
# unit.mk : grf_rrb unit test in the simulator and in Verilator
# ============================================================================

RRB_BUILD   := $(BUILD)/rrb
RRB_SOURCES := -f dv/unit/rrb/tb.f

TESTS += rrb rrb_vlt

.PHONY: test-rrb test-rrb_vlt

test-rrb:
	$(call sim_run,tb_grf_rrb,$(RRB_SOURCES),1)
	$(call sim_run,tb_grf_rrb,$(RRB_SOURCES),2)

$(eval $(call vlt_unit,rrb_vlt,tb_grf_rrb,$(RRB_SOURCES),$(RRB_BUILD)/vlt))

test-rrb_vlt: $(RRB_BUILD)/vlt/Vtb_grf_rrb
	$(call vlt_exec,tb_grf_rrb,$(RRB_BUILD)/vlt,1,rrb_vlt.1)
	$(call vlt_exec,tb_grf_rrb,$(RRB_BUILD)/vlt,2,rrb_vlt.2)
