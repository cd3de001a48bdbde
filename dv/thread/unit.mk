# =============================================================================
# dv/thread/unit.mk : job controller unit testbench
# =============================================================================

UNIT_TESTS += test-thread
.PHONY: test-thread
test-thread:
	mkdir -p $(BUILD)/thread
	$(call sim_run,dv/thread/tb_thread.f,tb_thread,$(SEED),$(BUILD)/thread/sim.log,)
	@grep "^[0-9]* passed, [0-9]* failed" $(BUILD)/thread/sim.log
