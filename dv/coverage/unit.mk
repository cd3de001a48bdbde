# =============================================================================
# dv/coverage/unit.mk : line and branch coverage of the test runs
# =============================================================================

COV_BUILD      := $(BUILD)/cov
COV_LIMIT      ?= 90
COV_OPTIMIZE   ?= tb_top,tb_core,tb_seq,tb_mont

# Under make test the runs of the coverage set run as Verilator builds that
# record line and branch points, and coverage merges what those runs wrote.
# Every other run of make test runs once, in the simulator, so no case is
# simulated twice. With COV_ALL=1 every run of make test is a coverage run
# (the whole set). A test named on its own (make test-alu, as the mutant
# runner calls it) runs in the simulator. The first coverage run of each make
# invocation empties the build and data folders, so that no build of an
# earlier tree and no data of an earlier run is used.
COV_SIM_EXE    := $(PYTHON) dv/coverage/cov_run.py
COV_SESSION    := $(shell date +%s.%N)
COV_SIM_FLAGS   = --timescale 1ns/1ps --obj $(abspath $(COV_BUILD))/obj \
                  --data $(abspath $(COV_BUILD))/data --optimize $(COV_OPTIMIZE) \
                  --session $(COV_SESSION)
COV_ALL        ?= 0

# The coverage set: the runs that the rank table of the whole set names as
# reaching every point the whole set reaches, less top_dh_large (908 s of
# processor time for nine points of its own), and the runs that joined after
# that table, which have no rank yet. Coverage document, section Coverage set.
COV_TOP_RUNS   ?= ecc_slot_access ecdh_p521 ecdsa_p192 high_address job_errors later_formats \
                  pk_faults prep_faults queues_reset record_error rsa_crt_short_primes \
                  rsa_crt_slot_128 store_flip x25519 wq_force held_flip ed25519_formats
COV_UNIT_RUNS  ?= test-thread test-keystore test-alu test-opmem test-regs test-cmpl test-dma \
                  test-sha512 test-seq-feature-bench test-seq-feature-core

ifneq ($(filter all check test coverage,$(or $(MAKECMDGOALS),all)),)
ifeq ($(COV_ALL),1)
COV_TARGETS     = test
else
COV_TARGETS     = top-build $(addprefix top-run-,$(COV_TOP_RUNS)) $(COV_UNIT_RUNS)
endif
$(COV_TARGETS): SIM_EXE = $(COV_SIM_EXE)
$(COV_TARGETS): SIM_FLAGS = $(COV_SIM_FLAGS)
$(COV_TARGETS): SIM_BUILD = $(COV_SIM_EXE) build $(COV_SIM_FLAGS)

# The sequencer vectors are split into parts that share one build. The
# array's proof bench, which assumes its own initial state, is left to
# formal-ci.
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
