# ============================================================================
# formal.mk : proofs of grf_rrb
# ============================================================================

SBY ?= sby

FORMAL           += rrb
FORMAL_TASKS_rrb := bmc prove cover

.PHONY: formal-rrb

# Runs every task of rrb.sby, or FORMAL_TASK alone; sby exits non-zero
# unless all of them pass
formal-rrb:
	@mkdir -p $(BUILD)/rrb/formal
	$(SBY) -f --prefix $(BUILD)/rrb/formal/rrb dv/formal/rrb/rrb.sby $(FORMAL_TASK)
