# =============================================================================
# dv/formal/unit.mk : key store, sequencer and combined proof targets
# =============================================================================

SBY           ?= sby
FORMAL_LIMIT  ?= 600
SEQ_TASKS     ?= fixed stalls abort bmc
SEQ_BMC_LIMIT ?= 1800

.PHONY: formal formal-keystore formal-seq formal-m18

# Every proof of the project, outside the CI set
formal: formal-keystore formal-seq formal-qmgr formal-mont formal-m18

formal-keystore:
	mkdir -p $(BUILD)/formal
	timeout $(FORMAL_LIMIT) $(SBY) -f -d $(BUILD)/formal/keystore formal/keystore/keystore.sby prove
	$(call sim_run,formal/keystore/tb_fv_keystore.f,tb_fv_keystore,$(SEED),$(BUILD)/formal/keystore_sim.log,)
	@tail -n 1 $(BUILD)/formal/keystore_sim.log

# The free-input task took 600 s to 720 s on a loaded machine, about a third
# of it in the front end, so it gets a limit of its own.
formal-seq:
	mkdir -p $(BUILD)/formal
	for task in $(SEQ_TASKS); do \
	  limit=$(FORMAL_LIMIT); [ $$task = bmc ] && limit=$(SEQ_BMC_LIMIT); \
	  timeout $$limit $(SBY) -f -d $(BUILD)/formal/seq_$$task formal/seq/seq.sby $$task || exit 1; \
	done
	$(call sim_run,formal/seq/tb_fv_seq.f,tb_fv_seq,$(SEED),$(BUILD)/formal/seq_sim.log,)
	@tail -n 1 $(BUILD)/formal/seq_sim.log

# Thread against a copy with mutant M18 applied, equivalent from reset
formal-m18:
	mkdir -p $(BUILD)/formal
	$(PYTHON) formal/thread/mutant_copy.py --id M18 --out $(BUILD)/formal/m18_copy
	M18_COPY=$(abspath $(BUILD))/formal/m18_copy \
	  timeout $(FORMAL_LIMIT) $(SBY) -f -d $(BUILD)/formal/m18 formal/thread/m18.sby prove
	sed 's|^ipk_thread_m18.sv|$(BUILD)/formal/m18_copy/ipk_thread_m18.sv|' formal/thread/tb_fv_thread_m18.f \
	  > $(BUILD)/formal/m18_copy/tb_fv_thread_m18.f
	$(call sim_run,$(BUILD)/formal/m18_copy/tb_fv_thread_m18.f,tb_fv_thread_m18,$(SEED),$(BUILD)/formal/m18_sim.log,)
	@tail -n 2 $(BUILD)/formal/m18_sim.log
