# =============================================================================
# dv/regs/unit.mk : register port bench and header check
# =============================================================================

REGS_RANDOM := $(if $(filter 1,$(LONG)),5000,300)

UNIT_TESTS += test-regs
.PHONY: test-regs
test-regs:
	mkdir -p $(BUILD)/regs
	$(PYTHON) dv/regs/check_header.py
	$(call sim_run,dv/regs/tb_regs.f,tb_regs,$(SEED),$(BUILD)/regs/sim.log,+seed=$(SEED) +random=$(REGS_RANDOM))
	grep -q '^[0-9]* passed, 0 failed' $(BUILD)/regs/sim.log
