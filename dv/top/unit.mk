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

# The 50-key scripts of the long set run in parts (NAME_part1 and on), whose
# counts must also be equal across the parts
TOP_SPLIT    = $(sort $(patsubst %_part1,%,$(filter %_part1,$(TOP_RUNS))))

UNIT_TESTS += test-top
.PHONY: test-top top-scripts top-list top-build
test-top: $(addprefix top-run-,$(TOP_ORDERED)) $(addprefix top-counts-,$(TOP_SPLIT))

top-list:
	mkdir -p $(TOP_BUILD) $(BUILD)/model
	rm -f $(TOP_BUILD)/*.log
	cd dv/model && $(PYTHON) -m unittest -q test_model test_queues test_ed25519
	$(PYTHON) dv/model/gen_top_tests.py --out $(BUILD)/model/cases $(TOP_LONG) \
	  --check $(TOP_CASES) --list $(TOP_BUILD)/scripts.txt

top-build:
	$(call sim_build,dv/top/tb_top.f,tb_top)

top-run-%: top-list top-build
	$(call sim_run,dv/top/tb_top.f,tb_top,$(SEED),$(TOP_BUILD)/$*.log,+script=$(BUILD)/model/cases/top_$*.txt)

# Every part must give each count group the same two counts. The comparison
# is judged as a bench log whose one case is the script split.
.SECONDEXPANSION:
# The pattern's own % would take the stem before the second expansion, so the
# parts are matched through TOP_PERCENT.
TOP_PERCENT := %
top-counts-%: $$(addprefix top-run-,$$(filter $$*_part$$(TOP_PERCENT),$$(TOP_RUNS)))
	awk -v test=$* -v parts=$(words $(filter $*_part%,$(TOP_RUNS))) ' \
	  /^  counts / { group = $$2; sub(/:$$/, "", group); seen[group]++; jobs[group] += $$3; \
	    sub(/,$$/, "", $$6); sub(/,$$/, "", $$8); \
	    if (!(group in exec)) { exec[group] = $$6; total[group] = $$8 } \
	    else if ($$6 != exec[group] || $$8 != total[group]) differ[group] = 1 } \
	  END { bad = 0; groups = 0; \
	    for (group in seen) { groups++; if (seen[group] != parts || differ[group]) bad = 1; \
	      printf "  counts %s: %d jobs in %d of %d parts, exec_cycles %s, total_cycles %s%s\n", group, \
	        jobs[group], seen[group], parts, exec[group], total[group], differ[group] ? ", unequal" : "" } \
	    if (groups == 0) bad = 1; \
	    printf "%s %s\n%d passed, %d failed\n", bad ? "FAIL" : "PASS", test, !bad, bad }' \
	  $(patsubst %,$(TOP_BUILD)/%.log,$(filter $*_part%,$(TOP_RUNS))) > $(TOP_BUILD)/$*.log
	$(PYTHON) tools/check_sim_log.py --log $(TOP_BUILD)/$*.log --bench tb_top --rc 0
	@cat $(TOP_BUILD)/$*.log

# Rewrites the committed scripts from the model
top-scripts:
	$(PYTHON) dv/model/gen_top_tests.py --out $(TOP_CASES) --long
