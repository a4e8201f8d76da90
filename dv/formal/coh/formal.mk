# ============================================================================
# formal.mk : proofs of grf_coh
# ============================================================================

SBY ?= sby

FORMAL += coh

.PHONY: formal-coh

# Runs every task of coh.sby; sby exits non-zero unless all of them pass
formal-coh:
	@mkdir -p $(BUILD)/formal/coh
	$(SBY) -f --prefix $(BUILD)/formal/coh/coh dv/formal/coh/coh.sby
