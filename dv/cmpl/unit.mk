# =============================================================================
# dv/cmpl/unit.mk : completion unit testbench
# =============================================================================

CMPL_SEED      ?= 7
CMPL_LONG      := $(if $(filter 1,$(LONG)),+long=1,)

UNIT_TESTS += test-cmpl
.PHONY: test-cmpl
test-cmpl:
	mkdir -p $(BUILD)/cmpl
	$(call sim_run,dv/cmpl/tb_cmpl.f,tb_cmpl,$(SEED),$(BUILD)/cmpl/sim.log,+seed=$(CMPL_SEED) $(CMPL_LONG))
	@tail -n 1 $(BUILD)/cmpl/sim.log
