# =============================================================================
# dv/coverage/unit.mk : line and branch coverage of every bench
# =============================================================================

COV_BUILD     := $(BUILD)/cov
COV_JOBS      ?= 3
COV_LIMIT     ?= 90
COV_OPTIMIZE  ?= tb_top,tb_core,tb_seq,tb_mont
COV_FIRST     := test-top test-seq test-mont
COV_TESTS      = $(foreach test,$(COV_FIRST),$(filter $(test),$(UNIT_TESTS))) \
                 $(sort $(filter-out $(COV_FIRST),$(UNIT_TESTS)))

# Every unit test runs as its own fragment gives it, with the simulator swapped
# for a Verilator build that records line and branch points. The long runs
# start first and are compiled with optimization.
COV_SIM_EXE   := $(PYTHON) dv/coverage/cov_run.py
COV_SIM_FLAGS  = --timescale 1ns/1ps --obj $(COV_BUILD)/obj --data $(COV_BUILD)/data \
                 --optimize $(COV_OPTIMIZE)

.PHONY: coverage

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
coverage:
	rm -rf $(COV_BUILD)/obj $(COV_BUILD)/data $(COV_BUILD)/runs $(COV_BUILD)/status \
	  $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat
	mkdir -p $(COV_BUILD)/status $(COV_BUILD)/data
	$(MAKE) --no-print-directory -j $(COV_JOBS) $(addprefix cov-run-,$(COV_TESTS))
	if ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1; then \
	  verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat && \
	  verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 \
	    $(COV_BUILD)/merged.dat > /dev/null; fi
	$(PYTHON) dv/coverage/coverage.py --data $(COV_BUILD)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --build $(COV_BUILD) \
	  --tests $(COV_TESTS) --limit $(COV_LIMIT) \
	  --top-log $(COV_BUILD)/runs/top/sim.log --top-scripts $(COV_BUILD)/runs/top/scripts.txt \
	  | tee $(COV_BUILD)/report.txt
	tail -n 1 $(COV_BUILD)/report.txt | grep -q '^coverage PASS'

# -----------------------------------------------------------------------------
# Unit tests under coverage
# -----------------------------------------------------------------------------
# A failing test leaves its status and log for the report, and the rest go on.
# The list of tests is complete only once every fragment is read, so it is
# expanded in the recipe above and not as prerequisites.
cov-run-%:
	$(MAKE) --no-print-directory $* BUILD=$(COV_BUILD)/runs \
	  SIM_EXE="$(COV_SIM_EXE)" SIM_FLAGS="$(COV_SIM_FLAGS)" \
	  > $(COV_BUILD)/status/$*.log 2>&1 \
	  && echo PASS > $(COV_BUILD)/status/$*.status \
	  || echo FAIL > $(COV_BUILD)/status/$*.status
