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

# Unbounded proofs by induction, then the reachability covers and the same
# properties as concurrent SVA in random runs of the harnesses; sby exits
# non-zero on a failed, unknown or unreached result. The ack tasks drive the
# completion unit alone under early acknowledgement.
QMGR_TASKS     := prove cover ack ack_cover

formal-qmgr:
	mkdir -p $(BUILD)/qmgr
	for task in $(QMGR_TASKS); do \
	  sby -f -d $(BUILD)/qmgr/formal_$$task formal/qmgr/qmgr.sby $$task || exit 1; \
	  grep -q "^PASS" $(BUILD)/qmgr/formal_$$task/status || exit 1; \
	done
	$(call sim_run,formal/qmgr/tb_fv_cmpl.f,tb_fv_cmpl,$(SEED),$(BUILD)/qmgr/formal_cmpl_sim.log,)
	$(call sim_run,formal/qmgr/tb_fv_qmgr.f,tb_fv_qmgr,$(SEED),$(BUILD)/qmgr/formal_sim.log,)
