# =============================================================================
# dv/seq/unit.mk : sequencer bench and microcode assembly
# =============================================================================

UNIT_TESTS += test-seq

SEQ_BUILD      := $(BUILD)/seq
SEQ_VSEED      ?= 7
SEQ_SOURCE     := ucode/ipk_main.uc ucode/ipk_rsa.uc ucode/ipk_ecc.uc ucode/ipk_x25519.uc
SEQ_PARTS      ?= 1
SEQ_CORE_PARTS ?= 1
SEQ_SPLIT      := $(PYTHON) dv/coverage/split_vectors.py
SEQ_GEN        := $(PYTHON) dv/seq/gen_vectors.py --seed $(SEQ_VSEED)
SEQ_PASSED     := "^[1-9][0-9]* passed, 0 failed"

.PHONY: test-seq test-seq-rom test-seq-bench test-seq-core test-seq-ladder ucode
.PHONY: seq-vectors seq-core-vectors seq-build seq-core-build

# Each bench's vectors may be split into parts that run side by side
test-seq: test-seq-asm test-seq-rom test-seq-bench test-seq-ladder test-seq-features test-seq-banks test-seq-ed25519

# The committed ROM must match a fresh assembly of the source, and its report
# must list every bank conflict that the decoded ROM shows.
test-seq-rom:
	mkdir -p $(SEQ_BUILD)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) --rom $(SEQ_BUILD)/ipk_ucode_rom.sv \
	    --report $(SEQ_BUILD)/schedule.txt --quiet
	cmp $(SEQ_BUILD)/ipk_ucode_rom.sv rtl/ipk_ucode_rom.sv \
	    || { echo "rtl/ipk_ucode_rom.sv is stale, run make ucode"; exit 1; }
	$(PYTHON) dv/seq/rom_banks.py --rom rtl/ipk_ucode_rom.sv --report $(SEQ_BUILD)/schedule.txt \
	    --out $(SEQ_BUILD)/rom_banks.log
	$(PYTHON) tools/check_sim_log.py --log $(SEQ_BUILD)/rom_banks.log --bench rom_banks --rc 0

# -----------------------------------------------------------------------------
# Sequencer with unit models, and the core with the real units
# -----------------------------------------------------------------------------
seq-vectors:
	mkdir -p $(SEQ_BUILD)
	$(SEQ_GEN) --long $(LONG) --out $(SEQ_BUILD)/vectors.txt
	$(SEQ_SPLIT) --vectors $(SEQ_BUILD)/vectors.txt --parts $(SEQ_PARTS) \
	    --out $(SEQ_BUILD)/vectors_%d.txt

seq-core-vectors:
	mkdir -p $(SEQ_BUILD)
	$(SEQ_GEN) --long $(LONG) --core 1 --out $(SEQ_BUILD)/core_vectors.txt
	$(SEQ_SPLIT) --vectors $(SEQ_BUILD)/core_vectors.txt --parts $(SEQ_CORE_PARTS) \
	    --out $(SEQ_BUILD)/core_vectors_%d.txt

seq-build:
	$(call sim_build,dv/seq/tb_seq.f,tb_seq)

seq-core-build:
	$(call sim_build,dv/seq/tb_core.f,tb_core)

test-seq-bench: $(addprefix test-seq-bench-,$(call parts,$(SEQ_PARTS)))
test-seq-core: $(addprefix test-seq-core-,$(call parts,$(SEQ_CORE_PARTS)))

test-seq-bench-%: seq-vectors seq-build
	$(call sim_run,dv/seq/tb_seq.f,tb_seq,$(SEED),$(SEQ_BUILD)/sim_$*.log,+vectors=$(SEQ_BUILD)/vectors_$*.txt)
	grep -qE $(SEQ_PASSED) $(SEQ_BUILD)/sim_$*.log

# The core bench prints each start of the ladder step for the step figures
test-seq-core-%: seq-core-vectors seq-core-build test-seq-rom
	$(call sim_run,dv/seq/tb_core.f,tb_core,$(SEED),$(SEQ_BUILD)/core_$*.log,+vectors=$(SEQ_BUILD)/core_vectors_$*.txt \
	    +step_addr=$$(awk '$$2 == "step_ab" {print $$1}' $(SEQ_BUILD)/schedule.txt))
	grep -qE $(SEQ_PASSED) $(SEQ_BUILD)/core_$*.log

test-seq-ladder: test-seq-core
	cat $(addprefix $(SEQ_BUILD)/core_,$(addsuffix .log,$(call parts,$(SEQ_CORE_PARTS)))) \
	    > $(SEQ_BUILD)/core_all.log
	$(PYTHON) dv/seq/ladder_step.py --log $(SEQ_BUILD)/core_all.log --out $(SEQ_BUILD)/ladder_step.log
	$(PYTHON) tools/check_sim_log.py --log $(SEQ_BUILD)/ladder_step.log --bench tb_core --rc 0

# -----------------------------------------------------------------------------
# Feature programs
# -----------------------------------------------------------------------------
# Trains and register pairs, from bench programs assembled ahead of the
# shipped ones into a ROM of the bench's own
SEQ_FEAT := $(SEQ_BUILD)/features

.PHONY: test-seq-features seq-feature-rom test-seq-feature-bench test-seq-feature-core

test-seq-features: test-seq-feature-bench test-seq-feature-core

seq-feature-rom:
	mkdir -p $(SEQ_FEAT)
	$(PYTHON) ucode/ipk_asm.py dv/seq/feat.uc $(SEQ_SOURCE) \
	    --rom $(SEQ_FEAT)/ipk_ucode_rom.sv --quiet
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_FEAT)/ipk_ucode_rom.sv#' dv/seq/tb_seq.f > $(SEQ_FEAT)/tb_seq.f
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_FEAT)/ipk_ucode_rom.sv#' dv/seq/tb_core.f > $(SEQ_FEAT)/tb_core.f
	$(SEQ_GEN) --features 1 --out $(SEQ_FEAT)/vectors.txt

test-seq-feature-bench: seq-feature-rom
	$(call sim_run,$(SEQ_FEAT)/tb_seq.f,tb_seq,$(SEED),$(SEQ_FEAT)/sim.log,+vectors=$(SEQ_FEAT)/vectors.txt)
	grep -qE $(SEQ_PASSED) $(SEQ_FEAT)/sim.log

test-seq-feature-core: seq-feature-rom
	$(call sim_run,$(SEQ_FEAT)/tb_core.f,tb_core,$(SEED),$(SEQ_FEAT)/core.log,+vectors=$(SEQ_FEAT)/vectors.txt)
	grep -qE $(SEQ_PASSED) $(SEQ_FEAT)/core.log

# -----------------------------------------------------------------------------
# Ed25519 base-point product
# -----------------------------------------------------------------------------
# The subroutine is not in the shipped ROM yet. A bench job around it is
# assembled ahead of the shipped programs and runs on both benches. Every run
# must take one execute count, and the core bench's step starts give the
# ladder step.
SEQ_ED        := $(SEQ_BUILD)/ed25519
SEQ_ED_SEED   ?= 8032
SEQ_ED_SOURCE := dv/tests/cases/ed25519_base_program.uc $(SEQ_SOURCE) ucode/ipk_ed25519.uc
SEQ_ED_GEN    := $(PYTHON) dv/seq/gen_ed25519.py

.PHONY: test-seq-ed25519 test-seq-ed25519-added test-seq-ed25519-bench test-seq-ed25519-core
.PHONY: seq-ed25519-rom

test-seq-ed25519: test-seq-ed25519-added test-seq-ed25519-bench test-seq-ed25519-core

seq-ed25519-rom:
	mkdir -p $(SEQ_ED)
	$(SEQ_ED_GEN) rom $(SEQ_ED_SOURCE) --out $(SEQ_ED)/ipk_ucode_rom.sv --step $(SEQ_ED)/step_addr.txt
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_ED)/ipk_ucode_rom.sv#' dv/seq/tb_seq.f > $(SEQ_ED)/tb_seq.f
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_ED)/ipk_ucode_rom.sv#' dv/seq/tb_core.f > $(SEQ_ED)/tb_core.f
	$(SEQ_ED_GEN) vectors --seed $(SEQ_ED_SEED) --core 0 --out $(SEQ_ED)/seq_vectors.txt
	$(SEQ_ED_GEN) vectors --seed $(SEQ_ED_SEED) --out $(SEQ_ED)/vectors.txt

# Added behind the shipped sources, the subroutine must leave every line of
# their report unchanged, and the shipped ROM must stay as committed.
test-seq-ed25519-added: test-seq-rom
	mkdir -p $(SEQ_ED)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) ucode/ipk_ed25519.uc --rom $(SEQ_ED)/added_rom.sv \
	    --report $(SEQ_ED)/added_schedule.txt --quiet
	$(PYTHON) dv/seq/same_banks.py report $(SEQ_BUILD)/schedule.txt $(SEQ_ED)/added_schedule.txt

test-seq-ed25519-bench: seq-ed25519-rom
	$(call sim_run,$(SEQ_ED)/tb_seq.f,tb_seq,$(SEED),$(SEQ_ED)/sim.log,+vectors=$(SEQ_ED)/seq_vectors.txt)
	grep -qE $(SEQ_PASSED) $(SEQ_ED)/sim.log
	$(SEQ_ED_GEN) counts --log $(SEQ_ED)/sim.log

test-seq-ed25519-core: seq-ed25519-rom
	$(call sim_run,$(SEQ_ED)/tb_core.f,tb_core,$(SEED),$(SEQ_ED)/core.log,+vectors=$(SEQ_ED)/vectors.txt \
	    +step_addr=$$(cat $(SEQ_ED)/step_addr.txt))
	grep -qE $(SEQ_PASSED) $(SEQ_ED)/core.log
	$(SEQ_ED_GEN) counts --log $(SEQ_ED)/core.log

# -----------------------------------------------------------------------------
# Assembler checks
# -----------------------------------------------------------------------------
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

# -----------------------------------------------------------------------------
# Start banks per program
# -----------------------------------------------------------------------------
# A program added behind the shipped ones must leave their start banks,
# schedules and the core bench's P-256 signature, ladder steps included,
# exactly as they are.
SEQ_BANKS       := $(SEQ_BUILD)/banks
SEQ_BANKS_EXTRA := dv/tests/cases/bank_extra_program.uc

.PHONY: test-seq-banks
test-seq-banks: test-seq-rom
	mkdir -p $(SEQ_BANKS)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) $(SEQ_BANKS_EXTRA) --rom $(SEQ_BANKS)/ipk_ucode_rom.sv \
	    --report $(SEQ_BANKS)/schedule.txt --quiet
	$(PYTHON) dv/seq/same_banks.py report $(SEQ_BUILD)/schedule.txt $(SEQ_BANKS)/schedule.txt
	sed 's#rtl/ipk_ucode_rom.sv#$(SEQ_BANKS)/ipk_ucode_rom.sv#' dv/seq/tb_core.f > $(SEQ_BANKS)/tb_core.f
	$(SEQ_GEN) --core 1 --ecc-only 1 --out $(SEQ_BANKS)/ecc_vectors.txt
	$(PYTHON) dv/seq/same_banks.py pick $(SEQ_BANKS)/ecc_vectors.txt $(SEQ_BANKS)/vectors.txt \
	    --opcode 0x10 --length 32
	$(call sim_run,dv/seq/tb_core.f,tb_core,$(SEED),$(SEQ_BANKS)/shipped.log,+vectors=$(SEQ_BANKS)/vectors.txt \
	    +step_addr=$$(awk '$$2 == "step_ab" {print $$1}' $(SEQ_BUILD)/schedule.txt))
	$(call sim_run,$(SEQ_BANKS)/tb_core.f,tb_core,$(SEED),$(SEQ_BANKS)/added.log,+vectors=$(SEQ_BANKS)/vectors.txt \
	    +step_addr=$$(awk '$$2 == "step_ab" {print $$1}' $(SEQ_BANKS)/schedule.txt))
	$(PYTHON) dv/seq/same_banks.py log $(SEQ_BANKS)/shipped.log $(SEQ_BANKS)/added.log

ucode:
	mkdir -p $(SEQ_BUILD)
	$(PYTHON) ucode/ipk_asm.py $(SEQ_SOURCE) --rom rtl/ipk_ucode_rom.sv \
	    --report $(SEQ_BUILD)/schedule.txt
