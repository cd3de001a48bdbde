# =============================================================================
# dv/sha512/unit.mk : SHA-512 core testbench
# =============================================================================

SHA_SEED       ?= 7
SHA_FIXTURE    := dv/tests/fixtures/fips180_sha512.txt

UNIT_TESTS += test-sha512
.PHONY: test-sha512
test-sha512:
	mkdir -p $(BUILD)/sha512
	$(PYTHON) dv/sha512/gen_vectors.py --seed $(SHA_SEED) --fixture $(SHA_FIXTURE) \
	  --out $(BUILD)/sha512/vectors.txt
	$(call sim_run,dv/sha512/tb_sha512.f,tb_sha512,$(SEED),$(BUILD)/sha512/sim.log,+vectors=$(BUILD)/sha512/vectors.txt)
	grep -q "^[0-9]* passed, 0 failed" $(BUILD)/sha512/sim.log
	@grep "^[0-9]* passed" $(BUILD)/sha512/sim.log
