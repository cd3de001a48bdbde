# =============================================================================
# dv/opmem/unit.mk : operand memory testbench
# =============================================================================

OPMEM_LONG     := $(if $(filter 1,$(LONG)),+long=1,)

UNIT_TESTS += test-opmem test-opmem-macros
.PHONY: test-opmem test-opmem-macros
test-opmem:
	mkdir -p $(BUILD)/opmem
	$(call sim_run,dv/opmem/tb_opmem.f,tb_opmem,$(SEED),$(BUILD)/opmem/sim.log,$(OPMEM_LONG))
	grep -q "^[0-9]* passed, 0 failed" $(BUILD)/opmem/sim.log
	@grep "^[0-9]* passed" $(BUILD)/opmem/sim.log

# The same bench on the RAM wrapper's macro mapping, with the macro's
# simulation model in place of the register model
test-opmem-macros:
	mkdir -p $(BUILD)/opmem
	$(call sim_run,dv/opmem/tb_opmem_macros.f,tb_opmem,$(SEED),$(BUILD)/opmem/sim_macros.log,$(OPMEM_LONG))
	grep -q "^[0-9]* passed, 0 failed" $(BUILD)/opmem/sim_macros.log
	@grep "^[0-9]* passed" $(BUILD)/opmem/sim_macros.log
