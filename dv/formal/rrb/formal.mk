# ============================================================================
# formal.mk : proofs of grf_rrb
# ============================================================================

SBY ?= sby

FORMAL += rrb

.PHONY: formal-rrb

# Runs every task of rrb.sby; sby exits non-zero unless all of them pass
formal-rrb:
	@mkdir -p $(BUILD)/rrb/formal
	$(SBY) -f --prefix $(BUILD)/rrb/formal/rrb dv/formal/rrb/rrb.sby
