# ============================================================================
# formal.mk : snoop path proofs across grf_coh, grf_dpipe_mp and grf_rrb
# ============================================================================

SBY          ?= sby
SNOOP_LIMIT  ?= 900

FORMAL += snoop

.PHONY: formal-snoop test-formal-snoop-park

# Tasks once and cover; sby exits non-zero unless both pass, and a task
# still running after SNOOP_LIMIT seconds fails
formal-snoop:
	@mkdir -p $(BUILD)/snoop/formal
	timeout $(SNOOP_LIMIT) $(SBY) -f --prefix $(BUILD)/snoop/formal/snoop dv/formal/snoop/snoop.sby once cover

# The parked-answer bound, registered as a test of its own
TESTS += formal-snoop-park
test-formal-snoop-park:
	@mkdir -p $(BUILD)/snoop/formal
	timeout $(SNOOP_LIMIT) $(SBY) -f --prefix $(BUILD)/snoop/formal/snoop dv/formal/snoop/snoop.sby park
