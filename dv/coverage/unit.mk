# =============================================================================
# dv/coverage/unit.mk : line and branch coverage of every bench
# =============================================================================

COV_BUILD      := $(BUILD)/cov
COV_JOBS       ?= $(shell nproc)
COV_LIMIT      ?= 90
COV_OPTIMIZE   ?= tb_top,tb_core,tb_seq,tb_mont
COV_SEQ_PARTS  ?= 4
COV_CORE_PARTS ?= 8
COV_FIRST      := test-seq test-mont
COV_TESTS       = $(filter-out test-top,$(foreach test,$(COV_FIRST),$(filter $(test),$(UNIT_TESTS))) \
                  $(sort $(filter-out $(COV_FIRST),$(UNIT_TESTS))))

# Top-level scripts known to run longest, started first
COV_TOP_FIRST  ?= ecdh_zero_entropy ecdh ecdsa_timing ecdsa_p256 ecdsa_secp256k1 ecdh_p521 \
                  ecdsa_p192 ecc_slot ecc_slot_p224 rsa_crt_large rsa_crt_short_primes dh_large \
                  modexp_large x25519 store_flip store_flip_ecc prep_faults_ecc queues_ring_4096 \
                  x25519_small_order sig_zero queues_wrr pe_force rsa_crt pk_faults

# Every unit test runs as its own fragment gives it, with the simulator swapped
# for a Verilator build that records line and branch points. The top-level
# scripts are the exception: each runs as its own job on one shared build.
# Under a parallel make the runs share its job slots, otherwise COV_JOBS.
COV_SIM_EXE    := $(PYTHON) dv/coverage/cov_run.py
COV_SIM_FLAGS   = --timescale 1ns/1ps --obj $(abspath $(COV_BUILD))/obj \
                  --data $(abspath $(COV_BUILD))/data --optimize $(COV_OPTIMIZE)
COV_SUBMAKE     = $(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(COV_JOBS)) \
                  SIM_EXE="$(COV_SIM_EXE)" SIM_FLAGS="$(COV_SIM_FLAGS)" \
                  SIM_BUILD="$(COV_SIM_EXE) build $(COV_SIM_FLAGS)" \
                  SEQ_PARTS=$(COV_SEQ_PARTS) SEQ_CORE_PARTS=$(COV_CORE_PARTS)

.PHONY: coverage cov-runs cov-top-build cov-top-cases

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------
coverage:
	rm -rf $(COV_BUILD)
	mkdir -p $(COV_BUILD)/status $(COV_BUILD)/data $(COV_BUILD)/top
	date +%s > $(COV_BUILD)/started
	/usr/bin/time -f '%e %U %S' -o $(COV_BUILD)/time.txt $(COV_SUBMAKE) cov-runs COV_UNITS="$(COV_TESTS)"
	if ls $(COV_BUILD)/data/*.dat > /dev/null 2>&1; then \
	  verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat && \
	  verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 \
	    $(COV_BUILD)/merged.dat > /dev/null; fi
	$(PYTHON) dv/coverage/coverage.py --data $(COV_BUILD)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --build $(COV_BUILD) --limit $(COV_LIMIT) \
	  --tests top-scripts top-build $(COV_TESTS) \
	  --top-logs $(COV_BUILD)/top --top-scripts $(COV_BUILD)/scripts.txt --rank \
	  $(if $(filter 1,$(LONG)),--long,) | tee $(COV_BUILD)/report.txt
	tail -n 1 $(COV_BUILD)/report.txt | grep -q '^coverage PASS'

# -----------------------------------------------------------------------------
# Runs under coverage
# -----------------------------------------------------------------------------
# The sequencer and array tests, whose runs are split, and the top-level build
# go first. The scripts follow, the longest first, and the short unit tests
# fill the slots left. Every run leaves its status and log for the report, so
# one failure does not stop the others. The scripts are written again and
# compared with the committed ones while the builds run, and the graph takes
# their names from the committed files, which that comparison checks.
COV_SCRIPTS = $(patsubst dv/tests/cases/top_%.txt,%,$(wildcard dv/tests/cases/top_*.txt))
COV_RUN_SCRIPTS = $(if $(filter 1,$(LONG)),$(COV_SCRIPTS),$(filter-out long_%,$(COV_SCRIPTS)))
COV_ORDERED = $(foreach script,$(COV_TOP_FIRST),$(filter $(script),$(COV_RUN_SCRIPTS))) \
              $(filter-out $(COV_TOP_FIRST),$(COV_RUN_SCRIPTS))

cov-runs: $(addprefix cov-run-,$(filter $(COV_FIRST),$(COV_UNITS))) cov-top-build cov-top-cases \
          $(addprefix cov-top-,$(COV_ORDERED)) \
          $(addprefix cov-run-,$(filter-out $(COV_FIRST),$(COV_UNITS)))

cov-top-cases:
	$(PYTHON) dv/model/gen_top_tests.py --out $(COV_BUILD)/cases $(TOP_LONG) \
	  --check $(TOP_CASES) --list $(COV_BUILD)/scripts.txt > $(COV_BUILD)/status/top-scripts.log 2>&1 \
	  && echo PASS > $(COV_BUILD)/status/top-scripts.status \
	  || echo FAIL > $(COV_BUILD)/status/top-scripts.status

cov-top-build:
	$(SIM_BUILD) -f dv/top/tb_top.f --top tb_top \
	  > $(COV_BUILD)/status/top-build.log 2>&1 \
	  && echo PASS > $(COV_BUILD)/status/top-build.status \
	  || echo FAIL > $(COV_BUILD)/status/top-build.status

cov-top-%: cov-top-build cov-top-cases
	($(call sim_run,dv/top/tb_top.f,tb_top,$(SEED),$(COV_BUILD)/top/$*.log,+script=$(COV_BUILD)/cases/top_$*.txt)) \
	  > $(COV_BUILD)/status/top-$*.log 2>&1 \
	  && echo PASS > $(COV_BUILD)/status/top-$*.status \
	  || echo FAIL > $(COV_BUILD)/status/top-$*.status

# The list of unit tests is complete only once every fragment is read, so the
# recipe of coverage hands it to the graph as COV_UNITS.
cov-run-%:
	$(MAKE) --no-print-directory $* BUILD=$(COV_BUILD)/runs \
	  > $(COV_BUILD)/status/$*.log 2>&1 \
	  && echo PASS > $(COV_BUILD)/status/$*.status \
	  || echo FAIL > $(COV_BUILD)/status/$*.status

# -----------------------------------------------------------------------------
# CI set
# -----------------------------------------------------------------------------
# Every run of the whole set is in the CI set unless COV_CI_LEAVE_OUT names
# it, by its script, unit test or part of a split test. A run is named there
# only once the rank table of the whole set's report shows that the runs kept
# reach every point it reaches. The cover points are judged from the logs of
# test-top, which runs every default script in the simulator, and the scripts
# run here are the ones test-top wrote and compared. The unit tests are known
# only once every fragment is read, hence the second expansion.
COV_CI_BUILD     := $(BUILD)/cov_ci
COV_CI_LEAVE_OUT ?= test-cmpl test-entropy test-opmem test-mont-main test-mont-alone test-mont-fv \
                    test-seq-bench-2 $(addprefix test-seq-core-,1 2 3 4 5 6) \
                    ecdh ecdh_zero_entropy ecdsa_p256 ecdsa_secp256k1 ecdsa_timing
COV_SPLIT        := test-seq test-mont
COV_CI_GOALS_test-seq  = $(filter-out $(COV_CI_LEAVE_OUT), \
                           $(addprefix test-seq-bench-,$(call parts,$(COV_SEQ_PARTS))) \
                           $(addprefix test-seq-core-,$(call parts,$(COV_CORE_PARTS))) \
                           test-seq-feature-bench test-seq-feature-core)
COV_CI_GOALS_test-mont = $(filter-out $(COV_CI_LEAVE_OUT),$(addprefix test-mont-,$(MONT_RUNS) fv))
COV_CI_UNITS     = $(foreach unit,$(filter-out $(COV_CI_LEAVE_OUT),$(COV_TESTS)), \
                     $(if $(filter $(unit),$(COV_SPLIT)),$(if $(COV_CI_GOALS_$(unit)),$(unit)),$(unit)))
COV_CI_SCRIPTS   = $(filter-out $(COV_CI_LEAVE_OUT),$(COV_ORDERED))
COV_CI_FLAGS     = --timescale 1ns/1ps --obj $(abspath $(COV_CI_BUILD))/obj \
                   --data $(abspath $(COV_CI_BUILD))/data --optimize $(COV_OPTIMIZE)
COV_CI_SIM       = SIM_EXE="$(COV_SIM_EXE)" SIM_FLAGS="$(COV_CI_FLAGS)" \
                   SIM_BUILD="$(COV_SIM_EXE) build $(COV_CI_FLAGS)" \
                   SEQ_PARTS=$(COV_SEQ_PARTS) SEQ_CORE_PARTS=$(COV_CORE_PARTS)

.PHONY: coverage-ci cov-ci-start cov-ci-top-build
.SECONDEXPANSION:

coverage-ci: cov-ci-top-build $$(addprefix cov-ci-run-,$$(filter $$(COV_FIRST),$$(COV_CI_UNITS))) \
             $$(addprefix cov-ci-top-,$$(COV_CI_SCRIPTS)) \
             $$(addprefix cov-ci-run-,$$(filter-out $$(COV_FIRST),$$(COV_CI_UNITS))) test-top
	verilator_coverage --write $(COV_CI_BUILD)/merged.dat $(COV_CI_BUILD)/data/*.dat
	$(PYTHON) dv/coverage/coverage.py --data $(COV_CI_BUILD)/merged.dat \
	  --exclude dv/coverage/exclusions.txt --build $(COV_CI_BUILD) --limit $(COV_LIMIT) \
	  --tests top-build $(COV_CI_UNITS) --top-runs $(COV_CI_SCRIPTS) \
	  --top-logs $(TOP_BUILD) --top-scripts $(TOP_BUILD)/scripts.txt > $(COV_CI_BUILD)/report.txt
	@tail -n 1 $(COV_CI_BUILD)/report.txt
	tail -n 1 $(COV_CI_BUILD)/report.txt | grep -q '^coverage PASS'

cov-ci-start:
	rm -rf $(COV_CI_BUILD)
	mkdir -p $(COV_CI_BUILD)/status $(COV_CI_BUILD)/data $(COV_CI_BUILD)/top
	date +%s > $(COV_CI_BUILD)/started

cov-ci-top-build: | cov-ci-start
	$(COV_SIM_EXE) build $(COV_CI_FLAGS) -f dv/top/tb_top.f --top tb_top \
	  > $(COV_CI_BUILD)/status/top-build.log 2>&1 \
	  && echo PASS > $(COV_CI_BUILD)/status/top-build.status \
	  || echo FAIL > $(COV_CI_BUILD)/status/top-build.status

cov-ci-top-%: private SIM_EXE = $(COV_SIM_EXE)
cov-ci-top-%: private SIM_FLAGS = $(COV_CI_FLAGS)
cov-ci-top-%: cov-ci-top-build top-list
	($(call sim_run,dv/top/tb_top.f,tb_top,$(SEED),$(COV_CI_BUILD)/top/$*.log,+script=$(BUILD)/model/cases/top_$*.txt)) \
	  > $(COV_CI_BUILD)/status/top-$*.log 2>&1 \
	  && echo PASS > $(COV_CI_BUILD)/status/top-$*.status \
	  || echo FAIL > $(COV_CI_BUILD)/status/top-$*.status

cov-ci-run-%: | cov-ci-start
	$(MAKE) --no-print-directory -k $(or $(COV_CI_GOALS_$*),$*) BUILD=$(COV_CI_BUILD)/runs $(COV_CI_SIM) \
	  > $(COV_CI_BUILD)/status/$*.log 2>&1 \
	  && echo PASS > $(COV_CI_BUILD)/status/$*.status \
	  || echo FAIL > $(COV_CI_BUILD)/status/$*.status
