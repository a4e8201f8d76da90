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

test-rrb_vlt:
	$(call vlt_run,tb_grf_rrb,$(RRB_SOURCES),$(RRB_BUILD)/vlt,1)
	$(RRB_BUILD)/vlt/Vtb_grf_rrb +verilator+rand+reset+2 +verilator+seed+2 +seed=2
