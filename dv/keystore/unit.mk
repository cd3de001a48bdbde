# =============================================================================
# dv/keystore/unit.mk : key store unit testbench
# =============================================================================

UNIT_TESTS += test-keystore
.PHONY: test-keystore
test-keystore:
	mkdir -p $(BUILD)/keystore
	$(call sim_run,dv/keystore/tb_keystore.f,tb_keystore,$(SEED),$(BUILD)/keystore/sim.log,)
	@tail -n 1 $(BUILD)/keystore/sim.log
