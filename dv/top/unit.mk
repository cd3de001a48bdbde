# =============================================================================
# dv/top/unit.mk : reference model self-test and top-level scripts
# =============================================================================

TOP_BUILD   := $(BUILD)/top
TOP_CASES   := dv/tests/cases
TOP_LONG    := $(if $(filter 1,$(LONG)),--long,)

# Every script runs as a simulation of its own, on one build of the bench
# where the simulator in use builds apart from running, so that the runs
# share the job slots of make -j. Those known to run longest are started
# first. A single script runs with TOP_SCRIPT=NAME.
TOP_SCRIPT  ?=
TOP_FIRST   ?= dh_large x25519_force_sweep queues_ring_4096 ecdh_zero_entropy ecdsa_p256 \
               ecdsa_secp256k1 ecdsa_timing store_flip_ecc ecdsa_p192 rsa_crt_short_primes \
               rsa_crt_large ecdh_p521 ladder_force x25519_order4_force ecc_slot_p224 \
               rsa_crt_prime_lengths
TOP_NAMES    = $(patsubst $(TOP_CASES)/top_%.txt,%,$(wildcard $(TOP_CASES)/top_*.txt))
TOP_RUNS     = $(or $(TOP_SCRIPT),$(if $(filter 1,$(LONG)),$(TOP_NAMES),$(filter-out long_%,$(TOP_NAMES))))
TOP_ORDERED  = $(filter $(TOP_RUNS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_RUNS))

UNIT_TESTS += test-top
.PHONY: test-top top-scripts top-list top-build
test-top: $(addprefix top-run-,$(TOP_ORDERED))

top-list:
	mkdir -p $(TOP_BUILD) $(BUILD)/model
	rm -f $(TOP_BUILD)/*.log
	cd dv/model && $(PYTHON) -m unittest -q test_model test_queues
	$(PYTHON) dv/model/gen_top_tests.py --out $(BUILD)/model/cases $(TOP_LONG) \
	  --check $(TOP_CASES) --list $(TOP_BUILD)/scripts.txt

top-build:
	$(call sim_build,dv/top/tb_top.f,tb_top)

top-run-%: top-list top-build
	$(call sim_run,dv/top/tb_top.f,tb_top,$(SEED),$(TOP_BUILD)/$*.log,+script=$(BUILD)/model/cases/top_$*.txt)

# Rewrites the committed scripts from the model
top-scripts:
	$(PYTHON) dv/model/gen_top_tests.py --out $(TOP_CASES) --long
