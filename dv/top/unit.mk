# =============================================================================
# dv/top/unit.mk : reference model self-test and top-level scripts
# =============================================================================

TOP_BUILD   := $(BUILD)/top
TOP_CASES   := dv/tests/cases
TOP_LONG    := $(if $(filter 1,$(LONG)),--long,)

# The scripts are dealt in turn to this many simulations, which run side by
# side under make -j. A single script runs with TOP_SCRIPT=NAME.
TOP_SHARDS  ?= 4
TOP_SCRIPT  ?=
TOP_PARTS   := $(if $(TOP_SCRIPT),1,$(shell seq 1 $(TOP_SHARDS)))

UNIT_TESTS += test-top
.PHONY: test-top top-scripts top-list
test-top: $(addprefix top-part-,$(TOP_PARTS))

top-list:
	mkdir -p $(TOP_BUILD) $(BUILD)/model
	cd dv/model && $(PYTHON) -m unittest -q test_model test_queues test_ed25519
	$(PYTHON) dv/model/gen_top_tests.py --out $(BUILD)/model/cases $(TOP_LONG) \
	  --check $(TOP_CASES) --list $(TOP_BUILD)/scripts.txt
	if [ -n "$(TOP_SCRIPT)" ]; then \
	  grep '/top_$(TOP_SCRIPT)\.txt$$' $(TOP_BUILD)/scripts.txt > $(TOP_BUILD)/scripts1.txt; \
	else \
	  for part in $(TOP_PARTS); do \
	    awk -v parts=$(words $(TOP_PARTS)) -v part=$$part '(NR - 1) % parts == part - 1' \
	      $(TOP_BUILD)/scripts.txt > $(TOP_BUILD)/scripts$$part.txt; \
	  done; \
	fi

top-part-%: top-list
	$(call sim_run,dv/top/tb_top.f,tb_top,$(SEED),$(TOP_BUILD)/sim$*.log,+scripts=$(TOP_BUILD)/scripts$*.txt)

# Rewrites the committed scripts from the model
top-scripts:
	$(PYTHON) dv/model/gen_top_tests.py --out $(TOP_CASES) --long
