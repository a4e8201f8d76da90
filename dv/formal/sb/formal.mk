# ============================================================================
# formal.mk : proofs of grf_sb
# ============================================================================

SBY ?= sby

FORMAL          += sb
FORMAL_TASKS_sb := prove cover

# A task run alone keeps a folder of its own, because sby keeps one status
# database for a prefix and two runs that open it at once can fail.
.PHONY: formal-sb

# Runs every task of sb.sby, or FORMAL_TASK alone; sby exits non-zero
# unless all of them pass
formal-sb:
	@mkdir -p $(BUILD)/formal/sb/$(or $(FORMAL_TASK),all)
	$(SBY) -f --prefix $(BUILD)/formal/sb/$(or $(FORMAL_TASK),all)/sb dv/formal/sb/sb.sby $(FORMAL_TASK)
