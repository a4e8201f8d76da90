# ============================================================================
# unit.mk : grf_atom unit test in the simulator and in Verilator
# ============================================================================

ATOM_BUILD   := $(BUILD)/atom
ATOM_SOURCES := -f dv/unit/atom/tb.f

TESTS += atom atom_vlt

.PHONY: test-atom test-atom_vlt

test-atom:
	$(call sim_run,tb_grf_atom,$(ATOM_SOURCES),1)
	$(call sim_run,tb_grf_atom,$(ATOM_SOURCES),2)

$(eval $(call vlt_unit,atom_vlt,tb_grf_atom,$(ATOM_SOURCES),$(ATOM_BUILD)/vlt))

test-atom_vlt: $(ATOM_BUILD)/vlt/Vtb_grf_atom
	$(call vlt_exec,tb_grf_atom,$(ATOM_BUILD)/vlt,1,atom_vlt.1)
	$(call vlt_exec,tb_grf_atom,$(ATOM_BUILD)/vlt,2,atom_vlt.2)
