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

# -----------------------------------------------------------------------------
# CI subset
# -----------------------------------------------------------------------------
# The quick array lemmas, every sequencer task and the three small proofs, each
# as its own job, longest first, in the job slots of a parallel make or else
# FCI_JOBS. A task that fails, stays undecided or runs past its limit fails the
# target, after every task has run.
FCI_BUILD  := $(BUILD)/formal_ci
FCI_JOBS   ?= $(shell nproc)
FCI_SEQ    := bmc stalls abort fixed
FCI_MONT   := sum sum_small mul words_mm_s3 words_mmx_s3 words_mm_s2 words_mmx_s2 \
              exact_mmx_s2 exact_mm_s2 exact_mmx_s3 exact_mm_s3 low_mmx low_mm
FCI_TASKS  := $(addprefix seq-,$(FCI_SEQ)) keystore m18 qmgr-prove qmgr-cover \
              seq-bench keystore-bench $(addprefix mont-,$(FCI_MONT))

.PHONY: formal-ci

formal-ci:
	rm -rf $(FCI_BUILD)
	mkdir -p $(FCI_BUILD)/run
	$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(FCI_JOBS)) \
	  $(addprefix fci-,$(FCI_TASKS))
	@printf '%-22s%8s%8s  %s\n' task wall cpu result > $(FCI_BUILD)/summary.txt; \
	for task in $(FCI_TASKS); do \
	  rc=$$(cat $(FCI_BUILD)/run/$$task.rc 2> /dev/null || echo none); \
	  set -- $$(tail -n 1 $(FCI_BUILD)/run/$$task.time 2> /dev/null); \
	  case $$rc in 0) result=PASS ;; none) result="NOT RUN" ;; *) result=FAIL ;; esac; \
	  [ ! -e $(FCI_BUILD)/run/fci-task-$$task.timeout ] || result=TIMEOUT; \
	  cpu=$$(echo "$${2:-0} $${3:-0}" | awk '{printf "%.0f", $$1 + $$2}'); \
	  printf '%-22s%7ss%7ss  %s\n' $$task "$${1:-?}" "$$cpu" "$$result"; \
	done >> $(FCI_BUILD)/summary.txt
	@cat $(FCI_BUILD)/summary.txt
	@failed=$$(tail -n +2 $(FCI_BUILD)/summary.txt | grep -cv ' PASS$$'); \
	[ $$failed -eq 0 ] || { echo "formal-ci: $$failed tasks did not pass, logs in $(FCI_BUILD)/run"; exit 1; }

# One task under time, its log and exit status kept for the summary
fci-%:
	/usr/bin/time -f '%e %U %S' -o $(FCI_BUILD)/run/$*.time \
	  $(MAKE) --no-print-directory fci-task-$* > $(FCI_BUILD)/run/$*.log 2>&1; \
	  echo $$? > $(FCI_BUILD)/run/$*.rc

fci-task-seq-%:
	timeout $(if $(filter bmc,$*),$(SEQ_BMC_LIMIT),$(FORMAL_LIMIT)) \
	  $(SBY) -f -d $(FCI_BUILD)/seq_$* formal/seq/seq.sby $* \
	  || { [ $$? -ne 124 ] || touch $(FCI_BUILD)/run/$@.timeout; exit 1; }

fci-task-keystore:
	timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FCI_BUILD)/keystore formal/keystore/keystore.sby prove \
	  || { [ $$? -ne 124 ] || touch $(FCI_BUILD)/run/$@.timeout; exit 1; }

fci-task-m18:
	$(PYTHON) formal/thread/mutant_copy.py --id M18 --out $(FCI_BUILD)/m18_copy
	M18_COPY=$(abspath $(FCI_BUILD))/m18_copy \
	  timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FCI_BUILD)/m18 formal/thread/m18.sby prove \
	  || { [ $$? -ne 124 ] || touch $(FCI_BUILD)/run/$@.timeout; exit 1; }
	sed 's|^ipk_thread_m18.sv|$(FCI_BUILD)/m18_copy/ipk_thread_m18.sv|' formal/thread/tb_fv_thread_m18.f \
	  > $(FCI_BUILD)/m18_copy/tb_fv_thread_m18.f
	$(call sim_run,$(FCI_BUILD)/m18_copy/tb_fv_thread_m18.f,tb_fv_thread_m18,$(SEED),$(FCI_BUILD)/m18_sim.log,)

fci-task-qmgr-%:
	timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FCI_BUILD)/qmgr_$* formal/qmgr/qmgr.sby $* \
	  || { [ $$? -ne 124 ] || touch $(FCI_BUILD)/run/$@.timeout; exit 1; }

# Each task gets its own folder, because tasks that share a prefix share one
# status database, which parallel runs corrupt.
fci-task-mont-%:
	cd formal/mont && timeout $(FORMAL_LIMIT) \
	  $(SBY) -f -d $(abspath $(FCI_BUILD))/mont_$* mont.sby $* \
	  || { [ $$? -ne 124 ] || touch $(abspath $(FCI_BUILD))/run/$@.timeout; exit 1; }

fci-task-seq-bench:
	$(call sim_run,formal/seq/tb_fv_seq.f,tb_fv_seq,$(SEED),$(FCI_BUILD)/seq_sim.log,)

fci-task-keystore-bench:
	$(call sim_run,formal/keystore/tb_fv_keystore.f,tb_fv_keystore,$(SEED),$(FCI_BUILD)/keystore_sim.log,)
