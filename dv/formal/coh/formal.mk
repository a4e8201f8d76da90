# ============================================================================
# formal.mk : proofs of grf_coh
# ============================================================================

SBY ?= sby

FORMAL           += coh
FORMAL_TASKS_coh := prove prove2 cover

.PHONY: formal-coh

# Runs every task of coh.sby, or FORMAL_TASK alone; sby exits non-zero
# unless all of them pass
formal-coh:
	@mkdir -p $(BUILD)/formal/coh
	$(SBY) -f --prefix $(BUILD)/formal/coh/coh dv/formal/coh/coh.sby $(FORMAL_TASK)
