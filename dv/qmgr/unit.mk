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

# Unbounded proof by induction, then the reachability covers and the same
# properties as concurrent SVA in a random run of the harness; sby exits
# non-zero on a failed, unknown or unreached result
formal-qmgr:
	mkdir -p $(BUILD)/qmgr
	sby -f -d $(BUILD)/qmgr/formal_prove formal/qmgr/qmgr.sby prove
	sby -f -d $(BUILD)/qmgr/formal_cover formal/qmgr/qmgr.sby cover
	grep -q "^PASS" $(BUILD)/qmgr/formal_prove/status
	grep -q "^PASS" $(BUILD)/qmgr/formal_cover/status
	$(call sim_run,formal/qmgr/tb_fv_qmgr.f,tb_fv_qmgr,$(SEED),$(BUILD)/qmgr/formal_sim.log,)
