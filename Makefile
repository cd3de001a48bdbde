# =============================================================================
# Makefile : lint, test, elab and mutant targets of the engine
# =============================================================================

include tools/sim.mk
include tools/syn.mk

BUILD        ?= build
PYTHON       ?= python3
SEED         ?= 1
LONG         ?= 0
TOP          ?= ipk_top
RTL_LIST     ?= rtl/ipk.f

UNIT_TESTS   :=
SIM_BUILD    ?=

# $(call sim_build,FILE_LIST,TOP) compiles a bench ahead of the runs that
# share it, where the simulator in use builds apart from running
sim_build    = $(if $(SIM_BUILD),$(SIM_BUILD) -f $(1) --top $(2),true)

# $(call parts,N) numbers the parts of a split run
parts        = $(shell seq 1 $(1))

-include $(sort $(wildcard dv/*/unit.mk))

.PHONY: all check test lint lint-verilator lint-slang elab synth mutants clean

all: check

# -----------------------------------------------------------------------------
# Continuous integration set
# -----------------------------------------------------------------------------
# The long jobs are named first, so that they take the first job slots. The
# coverage target takes its data from the runs of test.
check: formal-ci mutants test lint elab coverage
check: FCI_JOBS = 3

# The top-level scripts and the split sequencer and array runs start first
TEST_FIRST   := test-top test-seq test-mont
test: $(filter $(UNIT_TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(UNIT_TESTS))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	mkdir -p $(BUILD)/lint
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_LIST) rtl/lint_waivers.vlt

lint-slang:
	mkdir -p $(BUILD)/lint
	slang --top $(TOP) -f $(RTL_LIST) --error-limit 50 -Wextra -Werror

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
