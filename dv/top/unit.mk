# =============================================================================
# dv/top/unit.mk : reference model self-test and top-level scripts
# =============================================================================

TOP_BUILD   := $(BUILD)/top
TOP_CASES   := dv/tests/cases
TOP_LONG    := $(if $(filter 1,$(LONG)),--long,)

UNIT_TESTS += test-top
.PHONY: test-top top-scripts
test-top:
	mkdir -p $(TOP_BUILD) $(BUILD)/model
	cd dv/model && $(PYTHON) -m unittest -q test_model
	$(PYTHON) dv/model/gen_top_tests.py --out $(BUILD)/model/cases $(TOP_LONG) \
	  --check $(TOP_CASES) --list $(TOP_BUILD)/scripts.txt
	$(call sim_run,dv/top/tb_top.f,tb_top,$(SEED),$(TOP_BUILD)/sim.log,+scripts=$(TOP_BUILD)/scripts.txt)

# Rewrites the committed scripts from the model
top-scripts:
	$(PYTHON) dv/model/gen_top_tests.py --out $(TOP_CASES) --long
