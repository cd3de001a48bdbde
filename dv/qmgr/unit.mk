# =============================================================================
# dv/qmgr/unit.mk : queue manager testbench and proof
# =============================================================================

QMGR_SEED      ?= 5
QMGR_LONG      := $(if $(filter 1,$(LONG)),+long=1,)

UNIT_TESTS += test-qmgr
.PHONY: test-qmgr formal-qmgr
test-qmgr:
	mkdir -p $(BUILD)/qmgr
	$(call sim_run,dv/qmgr/tb_qmgr.f,tb_qmgr,$(SEED),$(BUILD)/qmgr/sim.log,+seed=$(QMGR_SEED) $(QMGR_LONG))
	grep -q "^[0-9]* passed, 0 failed" $(BUILD)/qmgr/sim.log
	@tail -n 1 $(BUILD)/qmgr/sim.log

# Outside the test set; the proof writes its own folder under build/
formal-qmgr:
	mkdir -p $(BUILD)/qmgr
	sby -f -d $(BUILD)/qmgr/formal formal/qmgr/qmgr.sby
	grep -q "DONE (PASS" $(BUILD)/qmgr/formal/status
