# =============================================================================
# dv/seq/unit.mk : sequencer bench and microcode assembly
# =============================================================================

UNIT_TESTS += test-seq

SEQ_BUILD  := $(BUILD)/seq
SEQ_VSEED  ?= 7
SEQ_SOURCE := ucode/ipk_main.uc ucode/ipk_rsa.uc ucode/ipk_ecc.uc ucode/ipk_x25519.uc

.PHONY: test-seq ucode

# The committed ROM must match a fresh assembly of the source.
test-seq: test-seq-asm
	mkdir -p $(SEQ_BUILD)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) --rom $(SEQ_BUILD)/ipk_ucode_rom.sv \
	    --report $(SEQ_BUILD)/schedule.txt --quiet
	cmp $(SEQ_BUILD)/ipk_ucode_rom.sv rtl/ipk_ucode_rom.sv \
	    || { echo "rtl/ipk_ucode_rom.sv is stale, run make ucode"; exit 1; }
	$(PYTHON) dv/seq/gen_vectors.py --seed $(SEQ_VSEED) --long $(LONG) \
	    --out $(SEQ_BUILD)/vectors.txt
	$(call sim_run,dv/seq/tb_seq.f,tb_seq,$(SEED),$(SEQ_BUILD)/sim.log,+vectors=$(SEQ_BUILD)/vectors.txt)
	grep -qE "^[1-9][0-9]* passed, 0 failed" $(SEQ_BUILD)/sim.log
	$(PYTHON) dv/seq/gen_vectors.py --seed $(SEQ_VSEED) --long $(LONG) --core 1 \
	    --out $(SEQ_BUILD)/core_vectors.txt
	$(call sim_run,dv/seq/tb_core.f,tb_core,$(SEED),$(SEQ_BUILD)/core.log,+vectors=$(SEQ_BUILD)/core_vectors.txt \
	    +step_addr=$$(awk '$$2 == "step_ab" {print $$1}' $(SEQ_BUILD)/schedule.txt))
	grep -qE "^[1-9][0-9]* passed, 0 failed" $(SEQ_BUILD)/core.log
	$(PYTHON) dv/seq/ladder_step.py --log $(SEQ_BUILD)/core.log --out $(SEQ_BUILD)/ladder_step.log
	$(PYTHON) tools/check_sim_log.py --log $(SEQ_BUILD)/ladder_step.log --bench tb_core --rc 0
	$(MAKE) --no-print-directory test-seq-features

# Trains and register pairs, from bench programs assembled ahead of the
# shipped ones into a ROM of the bench's own
SEQ_FEAT := $(SEQ_BUILD)/features

.PHONY: test-seq-features
test-seq-features:
	mkdir -p $(SEQ_FEAT)
	$(PYTHON) ucode/ipk_asm.py dv/seq/feat.uc $(SEQ_SOURCE) \
	    --rom $(SEQ_FEAT)/ipk_ucode_rom.sv --quiet
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_FEAT)/ipk_ucode_rom.sv#' dv/seq/tb_seq.f > $(SEQ_FEAT)/tb_seq.f
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_FEAT)/ipk_ucode_rom.sv#' dv/seq/tb_core.f > $(SEQ_FEAT)/tb_core.f
	$(PYTHON) dv/seq/gen_vectors.py --seed $(SEQ_VSEED) --features 1 \
	    --out $(SEQ_FEAT)/vectors.txt
	$(call sim_run,$(SEQ_FEAT)/tb_seq.f,tb_seq,$(SEED),$(SEQ_FEAT)/sim.log,+vectors=$(SEQ_FEAT)/vectors.txt)
	grep -qE "^[1-9][0-9]* passed, 0 failed" $(SEQ_FEAT)/sim.log
	$(call sim_run,$(SEQ_FEAT)/tb_core.f,tb_core,$(SEED),$(SEQ_FEAT)/core.log,+vectors=$(SEQ_FEAT)/vectors.txt)
	grep -qE "^[1-9][0-9]* passed, 0 failed" $(SEQ_FEAT)/core.log

# Sources the assembler must refuse, each at the line marked refused
SEQ_REFUSED := $(sort $(wildcard dv/tests/cases/seq_*.uc))

.PHONY: test-seq-asm
test-seq-asm:
	mkdir -p $(SEQ_BUILD)/refused
	for case in $(SEQ_REFUSED); do \
	  name=$$(basename $$case .uc); \
	  line=$$(grep -n '; refused$$' $$case | cut -d: -f1); \
	  if $(PYTHON) ucode/ipk_asm.py $$case --rom $(SEQ_BUILD)/refused/$$name.sv --quiet \
	      2> $(SEQ_BUILD)/refused/$$name.log; then \
	    echo "$$case: assembled, must be refused"; exit 1; fi; \
	  grep -q "^error: $$case:$$line: " $(SEQ_BUILD)/refused/$$name.log \
	    || { echo "$$case: not refused at line $$line"; cat $(SEQ_BUILD)/refused/$$name.log; exit 1; }; \
	done
	@echo "$(words $(SEQ_REFUSED)) refused sources checked"

ucode:
	mkdir -p $(SEQ_BUILD)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) --rom rtl/ipk_ucode_rom.sv \
	    --report $(SEQ_BUILD)/schedule.txt
