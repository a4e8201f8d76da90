# ============================================================================
# formal.mk : proofs of grf_coh
# ============================================================================

SBY ?= sby

FORMAL           += coh
FORMAL_TASKS_coh := prove prove2 cover

# A task run alone keeps a folder of its own, because sby keeps one status
# database for a prefix and two runs that open it at once can fail.
.PHONY: formal-coh

# Runs every task of coh.sby, or FORMAL_TASK alone; sby exits non-zero
# unless all of them pass
formal-coh:
	@mkdir -p $(BUILD)/formal/coh/$(or $(FORMAL_TASK),all)
	$(SBY) -f --prefix $(BUILD)/formal/coh/$(or $(FORMAL_TASK),all)/coh dv/formal/coh/coh.sby $(FORMAL_TASK)
