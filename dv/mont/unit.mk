# =============================================================================
# dv/mont/unit.mk : Montgomery array bench and proof
# =============================================================================

MONT_SEED  ?= 11
MONT_BUILD := $(BUILD)/mont

UNIT_TESTS += test-mont

.PHONY: test-mont formal-mont
test-mont:
	mkdir -p $(MONT_BUILD)
	$(PYTHON) dv/mont/gen_vectors.py --seed $(MONT_SEED) --long $(LONG) --out $(MONT_BUILD)/vectors.txt
	$(call sim_run,dv/mont/tb_mont.f,tb_mont,$(SEED),$(MONT_BUILD)/sim.log,+vectors=$(MONT_BUILD)/vectors.txt)
	@grep -E "^PERF|passed," $(MONT_BUILD)/sim.log
