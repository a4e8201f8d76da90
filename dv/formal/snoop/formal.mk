# ============================================================================
# formal.mk : snoop path proofs across grf_coh, grf_dpipe_mp and grf_rrb
# ============================================================================

SBY          ?= sby
SNOOP_LIMIT  ?= 1100

FORMAL             += snoop
FORMAL_TASKS_snoop := once park cover

# A task run alone keeps a folder of its own, because sby keeps one status
# database for a prefix and two runs that open it at once can fail.
.PHONY: formal-snoop formal-snoop-park

# Tasks once, park and cover side by side, or FORMAL_TASK alone; sby exits
# non-zero unless all of them pass, and a task still running after
# SNOOP_LIMIT seconds fails
formal-snoop:
	@mkdir -p $(BUILD)/snoop/formal/$(or $(FORMAL_TASK),all)
	timeout $(SNOOP_LIMIT) $(SBY) -f --prefix $(BUILD)/snoop/formal/$(or $(FORMAL_TASK),all)/snoop dv/formal/snoop/snoop.sby \
	  $(or $(FORMAL_TASK),$(FORMAL_TASKS_snoop))

# The parked-answer bound alone
formal-snoop-park:
	@mkdir -p $(BUILD)/snoop/formal/park
	timeout $(SNOOP_LIMIT) $(SBY) -f --prefix $(BUILD)/snoop/formal/park/snoop dv/formal/snoop/snoop.sby park
