# =============================================================================
# dv/alu/unit.mk : ALU lane testbench
# =============================================================================

ALU_SEED       ?= 11
ALU_GEN_FLAGS  := $(if $(filter 1,$(LONG)),--long,)

UNIT_TESTS += test-alu
.PHONY: test-alu
test-alu:
	mkdir -p $(BUILD)/alu
	$(PYTHON) dv/alu/gen_vectors.py --seed $(ALU_SEED) $(ALU_GEN_FLAGS) --out $(BUILD)/alu/vectors.txt
	$(call sim_run,dv/alu/tb_alu.f,tb_alu,$(SEED),$(BUILD)/alu/sim.log,+vectors=$(BUILD)/alu/vectors.txt)
	grep -q "^[0-9]* passed, 0 failed" $(BUILD)/alu/sim.log
	@grep "^[0-9]* passed" $(BUILD)/alu/sim.log
