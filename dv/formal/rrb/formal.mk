# ============================================================================
# formal.mk : proofs of grf_rrb
# ============================================================================

SBY ?= sby

FORMAL           += rrb
FORMAL_TASKS_rrb := bmc prove cover

# A task run alone keeps a folder of its own, because sby keeps one status
# database for a prefix and two runs that open it at once can fail.
.PHONY: formal-rrb

# Runs every task of rrb.sby, or FORMAL_TASK alone; sby exits non-zero
# unless all of them pass
formal-rrb:
	@mkdir -p $(BUILD)/rrb/formal/$(or $(FORMAL_TASK),all)
	$(SBY) -f --prefix $(BUILD)/rrb/formal/$(or $(FORMAL_TASK),all)/rrb dv/formal/rrb/rrb.sby $(FORMAL_TASK)
