# ============================================================================
# unit.mk : grf_mshr unit test in the simulator and in Verilator
# ============================================================================

MSHR_BUILD   := $(BUILD)/mshr
MSHR_SOURCES := -f dv/unit/mshr/tb.f

TESTS += mshr mshr_vlt

.PHONY: test-mshr test-mshr_vlt

# Seeds 6 and 8 hold snoops on the line of a queued WriteBack while reads
# pass it, which the model once counted as unfair.
test-mshr:
	$(call sim_run,tb_grf_mshr,$(MSHR_SOURCES),1)
	$(call sim_run,tb_grf_mshr,$(MSHR_SOURCES),2)
	$(call sim_run,tb_grf_mshr,$(MSHR_SOURCES),6)
	$(call sim_run,tb_grf_mshr,$(MSHR_SOURCES),8)

$(eval $(call vlt_unit,mshr_vlt,tb_grf_mshr,$(MSHR_SOURCES),$(MSHR_BUILD)/vlt))

test-mshr_vlt: $(MSHR_BUILD)/vlt/Vtb_grf_mshr
	$(call vlt_exec,tb_grf_mshr,$(MSHR_BUILD)/vlt,1,mshr_vlt.1)
	$(call vlt_exec,tb_grf_mshr,$(MSHR_BUILD)/vlt,2,mshr_vlt.2)
