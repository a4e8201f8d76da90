# ============================================================================
# unit.mk
# Wrapper tests in the simulator and in Verilator
# ============================================================================

COMMON_BUILD := $(BUILD)/unit/common
COMMON_SEED  ?= 1

COMMON_RAM_SOURCES := -f rtl/common.f $(MACRO_MODELS) dv/sva/grf_ram_sp_sva.sv \
                      dv/unit/common/tb_grf_ram_sp_case.sv dv/unit/common/tb_grf_ram_sp.sv
COMMON_GATE_SOURCES := -f rtl/common.f $(MACRO_MODELS) dv/sva/grf_clkgate_sva.sv \
                       dv/unit/common/tb_grf_clkgate.sv
COMMON_SYNC_SOURCES := -f rtl/common.f dv/sva/grf_reset_sync_sva.sv \
                       dv/unit/common/tb_grf_reset_sync.sv
COMMON_RAM_2P_SOURCES := -f rtl/common.f $(MACRO_MODELS) dv/sva/grf_ram_2p_sva.sv dv/unit/common/tb_grf_ram_2p.sv
COMMON_FIFO_SOURCES := -f rtl/common.f dv/sva/grf_fifo_sva.sv \
                       dv/unit/common/tb_grf_fifo_case.sv dv/unit/common/tb_grf_fifo.sv

TESTS += common_ram_sp common_clkgate common_clkgate_cell common_reset_sync common_ram_2p common_fifo
TESTS += common_ram_sp_vlt common_clkgate_vlt common_clkgate_cell_vlt common_reset_sync_vlt common_ram_2p_vlt
TESTS += common_fifo_vlt

.PHONY: test-common_ram_sp test-common_clkgate test-common_clkgate_cell test-common_reset_sync
.PHONY: test-common_ram_sp_vlt test-common_clkgate_vlt test-common_clkgate_cell_vlt
.PHONY: test-common_reset_sync_vlt test-common_ram_2p test-common_ram_2p_vlt test-common_fifo test-common_fifo_vlt

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------

test-common_ram_sp:
	$(call sim_run,tb_grf_ram_sp,$(COMMON_RAM_SOURCES),$(COMMON_SEED))

test-common_clkgate:
	$(call sim_run,tb_grf_clkgate,$(COMMON_GATE_SOURCES),$(COMMON_SEED))

# The synthesis view of the gate, on the model of the library cell
test-common_clkgate_cell:
	$(call sim_run,tb_grf_clkgate,+define+SYNTHESIS $(COMMON_GATE_SOURCES),$(COMMON_SEED))

test-common_reset_sync:
	$(call sim_run,tb_grf_reset_sync,$(COMMON_SYNC_SOURCES),$(COMMON_SEED))

test-common_ram_2p:
	$(call sim_run,tb_grf_ram_2p,$(COMMON_RAM_2P_SOURCES),$(COMMON_SEED))

test-common_fifo:
	$(call sim_run,tb_grf_fifo,$(COMMON_FIFO_SOURCES),$(COMMON_SEED))

# ----------------------------------------------------------------------------
# Verilator
# ----------------------------------------------------------------------------

$(eval $(call vlt_unit,common_ram_sp_vlt,tb_grf_ram_sp,$(COMMON_RAM_SOURCES),$(COMMON_BUILD)/ram_sp_vlt))

test-common_ram_sp_vlt: $(COMMON_BUILD)/ram_sp_vlt/Vtb_grf_ram_sp
	$(call vlt_exec,tb_grf_ram_sp,$(COMMON_BUILD)/ram_sp_vlt,$(COMMON_SEED),common_ram_sp_vlt)

$(eval $(call vlt_unit,common_clkgate_vlt,tb_grf_clkgate,$(COMMON_GATE_SOURCES),$(COMMON_BUILD)/clkgate_vlt))

test-common_clkgate_vlt: $(COMMON_BUILD)/clkgate_vlt/Vtb_grf_clkgate
	$(call vlt_exec,tb_grf_clkgate,$(COMMON_BUILD)/clkgate_vlt,$(COMMON_SEED),common_clkgate_vlt)

$(eval $(call vlt_unit,common_clkgate_cell_vlt,tb_grf_clkgate,+define+SYNTHESIS $(COMMON_GATE_SOURCES),$(COMMON_BUILD)/clkgate_cell_vlt))

test-common_clkgate_cell_vlt: $(COMMON_BUILD)/clkgate_cell_vlt/Vtb_grf_clkgate
	$(call vlt_exec,tb_grf_clkgate,$(COMMON_BUILD)/clkgate_cell_vlt,$(COMMON_SEED),common_clkgate_cell_vlt)

$(eval $(call vlt_unit,common_reset_sync_vlt,tb_grf_reset_sync,$(COMMON_SYNC_SOURCES),$(COMMON_BUILD)/reset_sync_vlt))

test-common_reset_sync_vlt: $(COMMON_BUILD)/reset_sync_vlt/Vtb_grf_reset_sync
	$(call vlt_exec,tb_grf_reset_sync,$(COMMON_BUILD)/reset_sync_vlt,$(COMMON_SEED),common_reset_sync_vlt)

$(eval $(call vlt_unit,common_ram_2p_vlt,tb_grf_ram_2p,$(COMMON_RAM_2P_SOURCES),$(COMMON_BUILD)/ram_2p_vlt))

test-common_ram_2p_vlt: $(COMMON_BUILD)/ram_2p_vlt/Vtb_grf_ram_2p
	$(call vlt_exec,tb_grf_ram_2p,$(COMMON_BUILD)/ram_2p_vlt,$(COMMON_SEED),common_ram_2p_vlt)

$(eval $(call vlt_unit,common_fifo_vlt,tb_grf_fifo,$(COMMON_FIFO_SOURCES),$(COMMON_BUILD)/fifo_vlt))

test-common_fifo_vlt: $(COMMON_BUILD)/fifo_vlt/Vtb_grf_fifo
	$(call vlt_exec,tb_grf_fifo,$(COMMON_BUILD)/fifo_vlt,$(COMMON_SEED),common_fifo_vlt)
