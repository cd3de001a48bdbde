# =============================================================================
# dv/opmem/unit.mk : operand memory testbench
# =============================================================================

OPMEM_LONG     := $(if $(filter 1,$(LONG)),+long=1,)

UNIT_TESTS += test-opmem
.PHONY: test-opmem
test-opmem:
	mkdir -p $(BUILD)/opmem
	$(call sim_run,dv/opmem/tb_opmem.f,tb_opmem,$(SEED),$(BUILD)/opmem/sim.log,$(OPMEM_LONG))
	grep -q "^[0-9]* passed, 0 failed" $(BUILD)/opmem/sim.log
	@grep "^[0-9]* passed" $(BUILD)/opmem/sim.log
