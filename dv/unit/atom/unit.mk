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

test-atom_vlt:
	$(call vlt_run,tb_grf_atom,$(ATOM_SOURCES),$(ATOM_BUILD)/vlt,1)
	$(ATOM_BUILD)/vlt/Vtb_grf_atom +verilator+rand+reset+2 +verilator+seed+2 +seed=2
