# ============================================================================
# formal.mk : proofs of grf_sb
# ============================================================================

SBY ?= sby

FORMAL          += sb
FORMAL_TASKS_sb := prove cover

.PHONY: formal-sb

# Runs every task of sb.sby, or FORMAL_TASK alone; sby exits non-zero
# unless all of them pass
formal-sb:
	@mkdir -p $(BUILD)/formal/sb
	$(SBY) -f --prefix $(BUILD)/formal/sb/sb dv/formal/sb/sb.sby $(FORMAL_TASK)
