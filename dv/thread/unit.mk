# =============================================================================
# dv/thread/unit.mk : job controller unit testbench
# =============================================================================

THREAD_JOBS    := $(if $(filter 1,$(LONG)),200,12)

UNIT_TESTS += test-thread
.PHONY: test-thread
test-thread:
	mkdir -p $(BUILD)/thread
	$(call sim_run,dv/thread/tb_thread.f,tb_thread,$(SEED),$(BUILD)/thread/sim.log,+jobs=$(THREAD_JOBS))
