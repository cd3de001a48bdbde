# =============================================================================
# dv/seq/unit.mk : sequencer bench and microcode assembly
# =============================================================================

UNIT_TESTS += test-seq

SEQ_BUILD  := $(BUILD)/seq
SEQ_VSEED  ?= 7
SEQ_SOURCE := ucode/ipk_main.uc

.PHONY: test-seq ucode

# The committed ROM must match a fresh assembly of the source.
test-seq:
	mkdir -p $(SEQ_BUILD)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) --rom $(SEQ_BUILD)/ipk_ucode_rom.sv \
	    --report $(SEQ_BUILD)/schedule.txt --quiet
	cmp $(SEQ_BUILD)/ipk_ucode_rom.sv rtl/ipk_ucode_rom.sv \
	    || { echo "rtl/ipk_ucode_rom.sv is stale, run make ucode"; exit 1; }
	$(PYTHON) dv/seq/gen_vectors.py --seed $(SEQ_VSEED) --long $(LONG) \
	    --out $(SEQ_BUILD)/vectors.txt
	$(call sim_run,dv/seq/tb_seq.f,tb_seq,$(SEED),$(SEQ_BUILD)/sim.log,+vectors=$(SEQ_BUILD)/vectors.txt)
	grep -qE "^[1-9][0-9]* passed, 0 failed" $(SEQ_BUILD)/sim.log
	$(call sim_run,dv/seq/tb_core.f,tb_core,$(SEED),$(SEQ_BUILD)/core.log,+vectors=$(SEQ_BUILD)/vectors.txt)
	grep -qE "^[1-9][0-9]* passed, 0 failed" $(SEQ_BUILD)/core.log

ucode:
	mkdir -p $(SEQ_BUILD)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) --rom rtl/ipk_ucode_rom.sv \
	    --report $(SEQ_BUILD)/schedule.txt
