# =============================================================================
# dv/formal/unit.mk : key store, sequencer and combined proof targets
# =============================================================================

SBY            ?= sby
FORMAL_LIMIT   ?= 600
SEQ_TASKS      ?= fixed stalls abort bmc rsa rsa_slot ecdsa ecdsa_slot ecdh x25519 \
                  ecdsa_cut ecdsa_slot_cut ecdh_cut x25519_cut
SEQ_NEGATIVE   ?= leak
SEQ_BMC_LIMIT  ?= 1800
SEQ_LONG_LIMIT ?= 3600
SEQ_FV         := $(BUILD)/formal/seq

.PHONY: formal formal-keystore formal-seq formal-m18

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
	for rom in rom cut leak; do \
	  $(PYTHON) formal/seq/fv_seq_exits.py --rom $(SEQ_FV)/$$rom/ipk_ucode_rom.sv \
	    --out $(SEQ_FV)/$$rom/fv_seq_exit_pkg.sv || exit 1; \
	done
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
	for rom in rom cut; do \
	  sed "s#^rtl/ipk_ucode_rom.sv#$(SEQ_FV)/$$rom/ipk_ucode_rom.sv\n$(SEQ_FV)/$$rom/fv_seq_exit_pkg.sv#" \
	    formal/seq/tb_fv_seq.f > $(SEQ_FV)/$$rom/tb_fv_seq.f; \
	done
	$(call sim_run,$(SEQ_FV)/rom/tb_fv_seq.f,tb_fv_seq,$(SEED),$(BUILD)/formal/seq_sim.log,)
	$(call sim_run,$(SEQ_FV)/cut/tb_fv_seq.f,tb_fv_seq,$(SEED),$(BUILD)/formal/seq_sim_cut.log,)
	@grep -h "^task\|passed" $(BUILD)/formal/seq_sim.log $(BUILD)/formal/seq_sim_cut.log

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
