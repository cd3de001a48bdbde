# =============================================================================
# dv/coverage/unit.mk : line and branch coverage of the test runs
# =============================================================================

COV_BUILD      := $(BUILD)/cov
COV_LIMIT      ?= 90
COV_OPTIMIZE   ?= tb_top,tb_core,tb_seq,tb_mont

# Under make test every bench runs as a Verilator build that records line and
# branch points, and coverage merges what those runs wrote. A test named on
# its own (make test-alu, as the mutant runner calls it) runs in the simulator.
# The first run of each make invocation empties the build and data folders,
# so that no build of an earlier tree and no data of an earlier run is used.
COV_SIM_EXE    := $(PYTHON) dv/coverage/cov_run.py
COV_SESSION    := $(shell date +%s.%N)
COV_SIM_FLAGS   = --timescale 1ns/1ps --obj $(abspath $(COV_BUILD))/obj \
                  --data $(abspath $(COV_BUILD))/data --optimize $(COV_OPTIMIZE) \
                  --session $(COV_SESSION)

test: SIM_EXE = $(COV_SIM_EXE)
test: SIM_FLAGS = $(COV_SIM_FLAGS)
test: SIM_BUILD = $(COV_SIM_EXE) build $(COV_SIM_FLAGS)

# The sequencer vectors are split into parts that share one build. The
# array's proof bench, which assumes its own initial state, is left to
# formal-ci.
ifneq ($(filter all check test coverage,$(or $(MAKECMDGOALS),all)),)
SEQ_PARTS      ?= 4
SEQ_CORE_PARTS ?= 8
MONT_FV        ?=
endif

.PHONY: coverage

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
coverage: test
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	$(PYTHON) dv/coverage/coverage.py --data $(COV_BUILD)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --build $(COV_BUILD) --limit $(COV_LIMIT) \
	  --top-logs $(TOP_BUILD) --top-scripts $(TOP_BUILD)/scripts.txt \
	  $(if $(filter 1,$(LONG)),--long,) $(if $(COV_RANK),--rank,) > $(COV_BUILD)/report.txt
	@tail -n 1 $(COV_BUILD)/report.txt
	tail -n 1 $(COV_BUILD)/report.txt | grep -q '^coverage PASS'
