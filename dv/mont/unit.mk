# =============================================================================
# dv/mont/unit.mk : Montgomery array bench and proof
# =============================================================================

MONT_SEED  ?= 11
MONT_BUILD := $(BUILD)/mont
MONT_GEN   := $(PYTHON) dv/mont/gen_vectors.py --seed $(MONT_SEED) --long $(LONG)
MONT_LIMIT ?= 3600
MONT_TASKS ?= mul exact_mmx_s2 exact_mm_s2 exact_mmx_s3 exact_mm_s3 low_mmx low_mm \
              words_mmx_s2 words_mm_s2 words_mmx_s3 words_mm_s3 sum sum_small \
              mmx_s2 mm_s2 mmx_s3 mm_s3 mmx_s2_full mmx_s3_full mmx_s2_lanes wq_queue wq_order wq_room \
              wq_dest

UNIT_TESTS += test-mont

.PHONY: test-mont formal-mont mont-vectors mont-build

# The values run changes every operand value and the alone run drops
# thread 1. Their access traces must match the main run cycle for cycle.
MONT_RUNS := main values alone

# The proof bench is left out where the set runs under coverage, because
# formal-ci runs it in the simulator there
MONT_FV   ?= fv

test-mont: $(addprefix test-mont-,$(MONT_RUNS) $(MONT_FV))
	cmp $(MONT_BUILD)/trace_main.txt $(MONT_BUILD)/trace_values.txt
	grep '^0 ' $(MONT_BUILD)/trace_main.txt | cmp - $(MONT_BUILD)/trace_alone.txt
	@grep -E "^PERF|passed," $(addprefix $(MONT_BUILD)/sim_,$(addsuffix .log,$(MONT_RUNS) $(MONT_FV)))
	@echo "test-mont: access traces equal across operand values and with thread 1 idle"

mont-vectors:
	mkdir -p $(MONT_BUILD)
	$(MONT_GEN) --values 1 --out $(MONT_BUILD)/vectors_main.txt
	$(MONT_GEN) --values 2 --out $(MONT_BUILD)/vectors_values.txt
	grep -v '^[A-Z] 1 ' $(MONT_BUILD)/vectors_main.txt > $(MONT_BUILD)/vectors_alone.txt

mont-build:
	$(call sim_build,dv/mont/tb_mont.f,tb_mont)

test-mont-main test-mont-values test-mont-alone: test-mont-%: mont-vectors mont-build
	$(call sim_run,dv/mont/tb_mont.f,tb_mont,$(SEED),$(MONT_BUILD)/sim_$*.log,+vectors=$(MONT_BUILD)/vectors_$*.txt +trace=$(MONT_BUILD)/trace_$*.txt)

test-mont-fv:
	mkdir -p $(MONT_BUILD)
	$(call sim_run,dv/mont/tb_mont_fv.f,tb_mont_fv,$(SEED),$(MONT_BUILD)/sim_fv.log,)

# Array lemmas, row-step lemmas and the multiplier, one task at a time. A task
# that fails, stays undecided or runs past MONT_LIMIT seconds stops the target.
# The benches run first, so that a failing proof still leaves them checked.
formal-mont:
	mkdir -p $(MONT_BUILD)/formal
	$(call sim_run,formal/mont/tb_fv_mont_wq.f,tb_fv_mont_wq,$(SEED),$(MONT_BUILD)/formal/sim_fv_wq.log,)
	$(call sim_run,dv/mont/tb_mont_fv.f,tb_mont_fv,$(SEED),$(MONT_BUILD)/formal/sim_fv.log,)
	@tail -n 1 $(MONT_BUILD)/formal/sim_fv.log
	cd formal/mont && for task in $(MONT_TASKS); do \
	  timeout $(MONT_LIMIT) $(SBY) -f --prefix $(abspath $(MONT_BUILD))/formal/mont mont.sby $$task || exit 1; \
	done
