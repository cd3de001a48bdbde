# =============================================================================
# dv/entropy/unit.mk : entropy pool unit testbench
# =============================================================================

UNIT_TESTS += test-entropy
.PHONY: test-entropy
test-entropy:
	mkdir -p $(BUILD)/entropy
	$(call sim_run,dv/entropy/tb_entropy.f,tb_entropy,$(SEED),$(BUILD)/entropy/sim.log,)
