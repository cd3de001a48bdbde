# =============================================================================
# dv/formal/unit.mk : key store, sequencer and combined proof targets
# =============================================================================

SBY            ?= sby
FORMAL_LIMIT   ?= 600
SEQ_TASKS      ?= fixed stalls abort bmc rsa rsa_slot ecdsa ecdsa_slot ecdh ecdh_gen x25519 \
                  ecdsa_cut ecdsa_slot_cut ecdh_cut x25519_cut
SEQ_NEGATIVE   ?= leak
SEQ_BMC_LIMIT  ?= 1800
SEQ_LONG_LIMIT ?= 3600
SEQ_FV         := $(BUILD)/formal/seq

.PHONY: formal formal-keystore formal-seq formal-m18

# Exit package and pair-bench file list beside the ROM copy in folder $(1)
define seq_rom_files
	$(PYTHON) formal/seq/fv_seq_exits.py --rom $(1)/ipk_ucode_rom.sv --out $(1)/fv_seq_exit_pkg.sv
	sed "s#^rtl/ipk_ucode_rom.sv#$(1)/ipk_ucode_rom.sv\n$(1)/fv_seq_exit_pkg.sv#" \
	  formal/seq/tb_fv_seq.f > $(1)/tb_fv_seq.f
endef

# Every proof of the project, outside the CI set
formal: formal-keystore formal-seq formal-qmgr formal-mont formal-m18

formal-keystore:
	mkdir -p $(BUILD)/formal
	timeout $(FORMAL_LIMIT) $(SBY) -f -d $(BUILD)/formal/keystore formal/keystore/keystore.sby prove
	$(call sim_run,formal/keystore/tb_fv_keystore.f,tb_fv_keystore,$(SEED),$(BUILD)/formal/keystore_sim.log,)
	@tail -n 1 $(BUILD)/formal/keystore_sim.log

# The free-input task took 600 s to 720 s on a loaded machine, about a third
# of it in the front end, so it gets a limit of its own, as do the RSA and
# ECC tasks. Three ROMs are built: the committed one, one whose ladders stop
# after six steps (the _cut tasks) and one with a branch on the ladder bit
# planted in step_ab, on which the leak task must fail.
formal-seq:
	mkdir -p $(SEQ_FV)/rom $(SEQ_FV)/cut $(SEQ_FV)/leak
	cp rtl/ipk_ucode_rom.sv $(SEQ_FV)/rom/
	sed 's/^\( *ldc *c0 *\)lpairs$$/\1imm 3/' ucode/ipk_ecc.uc > $(SEQ_FV)/cut/ipk_ecc.uc
	sed 's/^\( *ldc *c0 *imm *\)320$$/\16/' ucode/ipk_x25519.uc > $(SEQ_FV)/cut/ipk_x25519.uc
	$(PYTHON) ucode/ipk_asm.py \
	  $(foreach f,$(SEQ_SOURCE),$(if $(filter %ecc.uc %x25519.uc,$(f)),$(SEQ_FV)/cut/$(notdir $(f)),$(f))) \
	  --rom $(SEQ_FV)/cut/ipk_ucode_rom.sv --quiet
	grep -q "imm 3" $(SEQ_FV)/cut/ipk_ecc.uc && grep -q "imm 6" $(SEQ_FV)/cut/ipk_x25519.uc
	sed '/^step_ab:/,/^ *xswap$$/s/^ *xswap$$/&\n        jf      step_ab_leak\nstep_ab_leak:/' \
	  ucode/ipk_ecc.uc > $(SEQ_FV)/leak/ipk_ecc.uc
	$(PYTHON) ucode/ipk_asm.py $(subst ucode/ipk_ecc.uc,$(SEQ_FV)/leak/ipk_ecc.uc,$(SEQ_SOURCE)) \
	  --rom $(SEQ_FV)/leak/ipk_ucode_rom.sv --quiet
	grep -q "jf step_ab_leak" $(SEQ_FV)/leak/ipk_ucode_rom.sv
	$(call seq_rom_files,$(SEQ_FV)/rom)
	$(call seq_rom_files,$(SEQ_FV)/cut)
	$(call seq_rom_files,$(SEQ_FV)/leak)
	for task in $(SEQ_TASKS) $(SEQ_NEGATIVE); do \
	  case $$task in \
	    bmc) limit=$(SEQ_BMC_LIMIT) ;; \
	    rsa*|ecd*|x25519*) limit=$(SEQ_LONG_LIMIT) ;; \
	    *) limit=$(FORMAL_LIMIT) ;; \
	  esac; \
	  case $$task in *_cut) rom=cut ;; leak) rom=leak ;; *) rom=rom ;; esac; \
	  start=$$(date +%s); rc=0; \
	  SEQ_ROM=$(abspath $(SEQ_FV))/$$rom \
	    timeout $$limit $(SBY) -f -d $(BUILD)/formal/seq_$$task formal/seq/seq.sby $$task || rc=$$?; \
	  echo "formal-seq $$task: $$(head -n 1 $(BUILD)/formal/seq_$$task/status 2>/dev/null), $$(( $$(date +%s) - start )) s"; \
	  if [ $$task = leak ]; then \
	    grep -q "^FAIL" $(BUILD)/formal/seq_leak/status || { echo "the planted leak was not found"; exit 1; }; \
	  elif [ $$rc -ne 0 ]; then exit 1; fi; \
	done
	$(call sim_run,$(SEQ_FV)/rom/tb_fv_seq.f,tb_fv_seq,$(SEED),$(BUILD)/formal/seq_sim.log,)
	$(call sim_run,$(SEQ_FV)/cut/tb_fv_seq.f,tb_fv_seq,$(SEED),$(BUILD)/formal/seq_sim_cut.log,)
	@grep -h "^task\|passed" $(BUILD)/formal/seq_sim.log $(BUILD)/formal/seq_sim_cut.log

# Thread against a copy with mutant M18 applied, equivalent from reset
formal-m18:
	mkdir -p $(BUILD)/formal
	$(PYTHON) formal/mutants/mutant_copy.py --id M18 --out $(BUILD)/formal/m18_copy
	M18_COPY=$(abspath $(BUILD))/formal/m18_copy \
	  timeout $(FORMAL_LIMIT) $(SBY) -f -d $(BUILD)/formal/m18 formal/thread/m18.sby prove
	sed 's|^ipk_thread_m18.sv|$(BUILD)/formal/m18_copy/ipk_thread_m18.sv|' formal/thread/tb_fv_thread_m18.f \
	  > $(BUILD)/formal/m18_copy/tb_fv_thread_m18.f
	$(call sim_run,$(BUILD)/formal/m18_copy/tb_fv_thread_m18.f,tb_fv_thread_m18,$(SEED),$(BUILD)/formal/m18_sim.log,)
	@tail -n 2 $(BUILD)/formal/m18_sim.log

# -----------------------------------------------------------------------------
# Equivalent mutants
# -----------------------------------------------------------------------------
# The design against a copy with mutant ID applied, under the equivalence
# checker, from formal/mutants/ID.eqy. The mutant runner calls this for every
# row of status equivalent. A partition left unproved fails the target. M06
# took 17 minutes of wall time for 15 of processor time beside other runs,
# so the limit is an hour.
EQ_LIMIT ?= 3600
EQ_JOBS  ?= 2

.PHONY: formal-eq
formal-eq: $(addprefix formal-eq-,$(notdir $(basename $(wildcard formal/mutants/M*.eqy))))

formal-eq-%:
	rm -rf $(BUILD)/formal/eq_$* && mkdir -p $(BUILD)/formal/eq_$*
	$(PYTHON) formal/mutants/mutant_copy.py --id $* --keep-name --out $(BUILD)/formal/eq_$*/gate
	sed 's#@GATE@#$(BUILD)/formal/eq_$*/gate#g' formal/mutants/$*.eqy > $(BUILD)/formal/eq_$*/$*.eqy
	timeout $(EQ_LIMIT) eqy -j $(EQ_JOBS) -f -d $(BUILD)/formal/eq_$*/run $(BUILD)/formal/eq_$*/$*.eqy \
	  > $(BUILD)/formal/eq_$*/eqy.log 2>&1 || { tail -n 20 $(BUILD)/formal/eq_$*/eqy.log; exit 1; }
	test -e $(BUILD)/formal/eq_$*/run/PASS
	@echo "$*: equivalent to the design, $$(grep -c '^EQY.*Proved equivalence' $(BUILD)/formal/eq_$*/eqy.log) partitions proved"

# -----------------------------------------------------------------------------
# CI subset
# -----------------------------------------------------------------------------
# The quick array lemmas, every sequencer task and the three small proofs, each
# as its own job, longest first, in FCI_JOBS slots of their own. In check the
# target keeps out of the calling make's slots, because in a clean-clone run
# its sequencer tasks held them for over 20 minutes while the coverage builds
# waited. A task that fails, stays undecided or runs past its limit fails the
# target, after every task has run.
FCI_BUILD  := $(BUILD)/formal_ci
FCI_JOBS   ?= $(shell nproc)
FCI_SEQ    := bmc stalls abort fixed
FCI_MONT   := sum sum_small mul wq_queue words_mm_s3 words_mmx_s3 words_mm_s2 words_mmx_s2 \
              exact_mmx_s2 exact_mm_s2 exact_mmx_s3 exact_mm_s3 low_mmx low_mm
FCI_TASKS  := $(addprefix seq-,$(FCI_SEQ)) keystore m18 qmgr-prove qmgr-cover \
              qmgr-ack qmgr-ack_cover \
              seq-bench keystore-bench qmgr-bench qmgr-ack-bench mont-bench $(addprefix mont-,$(FCI_MONT))

.PHONY: formal-ci

formal-ci:
	rm -rf $(FCI_BUILD)
	mkdir -p $(FCI_BUILD)/run $(FCI_BUILD)/seq_rom
	cp rtl/ipk_ucode_rom.sv $(FCI_BUILD)/seq_rom/
	$(call seq_rom_files,$(FCI_BUILD)/seq_rom)
	$(MAKE) --no-print-directory -j $(FCI_JOBS) $(addprefix fci-,$(FCI_TASKS))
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
	SEQ_ROM=$(abspath $(FCI_BUILD))/seq_rom timeout $(SEQ_BMC_LIMIT) \
	  $(SBY) -f -d $(FCI_BUILD)/seq_$* formal/seq/seq.sby $* \
	  || { [ $$? -ne 124 ] || touch $(FCI_BUILD)/run/$@.timeout; exit 1; }

fci-task-keystore:
	timeout $(FORMAL_LIMIT) $(SBY) -f -d $(FCI_BUILD)/keystore formal/keystore/keystore.sby prove \
	  || { [ $$? -ne 124 ] || touch $(FCI_BUILD)/run/$@.timeout; exit 1; }

fci-task-m18:
	$(PYTHON) formal/mutants/mutant_copy.py --id M18 --out $(FCI_BUILD)/m18_copy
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
	$(call sim_run,$(FCI_BUILD)/seq_rom/tb_fv_seq.f,tb_fv_seq,$(SEED),$(FCI_BUILD)/seq_sim.log,)

fci-task-keystore-bench:
	$(call sim_run,formal/keystore/tb_fv_keystore.f,tb_fv_keystore,$(SEED),$(FCI_BUILD)/keystore_sim.log,)

fci-task-qmgr-bench:
	$(call sim_run,formal/qmgr/tb_fv_qmgr.f,tb_fv_qmgr,$(SEED),$(FCI_BUILD)/qmgr_sim.log,)

fci-task-qmgr-ack-bench:
	$(call sim_run,formal/qmgr/tb_fv_cmpl.f,tb_fv_cmpl,$(SEED),$(FCI_BUILD)/qmgr_ack_sim.log,)

# In check the array test runs under coverage, so the simulator runs the
# array's proof bench here.
fci-task-mont-bench:
	$(call sim_run,dv/mont/tb_mont_fv.f,tb_mont_fv,$(SEED),$(FCI_BUILD)/mont_sim.log,)
