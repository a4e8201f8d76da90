# ============================================================================
# formal.mk : snoop path proofs across grf_coh, grf_dpipe_mp and grf_rrb
# ============================================================================

SBY ?= sby

FORMAL             += snoop
FORMAL_TASKS_snoop := once park cover

# The park task took 22 minutes in make ci at a load average of 25 on eight cores
FORMAL_LIMIT_snoop.park := 3900

# A task run alone keeps a folder of its own, because sby keeps one status
# database for a prefix and two runs that open it at once can fail.
.PHONY: formal-snoop formal-snoop-park

# Tasks once, park and cover side by side, or FORMAL_TASK alone; sby exits
# non-zero unless all of them pass
formal-snoop:
	@mkdir -p $(BUILD)/snoop/formal/$(or $(FORMAL_TASK),all)
	$(SBY) -f --prefix $(BUILD)/snoop/formal/$(or $(FORMAL_TASK),all)/snoop dv/formal/snoop/snoop.sby \
	  $(or $(FORMAL_TASK),$(FORMAL_TASKS_snoop))

# The parked-answer bound alone
formal-snoop-park:
	@$(MAKE) --no-print-directory formal-snoop FORMAL_TASK=park
