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

# The netlist of synth-unit from unknown register values under the same cases.
# It needs that netlist, so it stays outside the test set.
SHA_NETLIST    ?= $(BUILD)/synth_unit/ipk_sha512/ipk_sha512.v
SHA_GATE_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: test-sha512-gate
test-sha512-gate: SIM_FLAGS = $(GATE_SIM_FLAGS)
test-sha512-gate:
	@test -f $(SHA_NETLIST) || { echo "no netlist $(SHA_NETLIST), run make synth-unit SYN_UNIT=ipk_sha512 first"; exit 1; }
	mkdir -p $(BUILD)/sha512_gate
	$(PYTHON) dv/sha512/gen_vectors.py --seed $(SHA_SEED) --fixture $(SHA_FIXTURE) \
	  --out $(BUILD)/sha512_gate/vectors.txt
	printf '%s\n' $(filter-out rtl/ipk_sha512.sv dv/%,$(shell cat dv/sha512/tb_sha512.f)) $(SHA_NETLIST) \
	  $(wildcard $(SHA_GATE_CELLS)/*RVT*.v) $(SHA_GATE_CELLS)/empty.v dv/sha512/tb_sha512.sv \
	  > $(BUILD)/sha512_gate/tb.f
	$(call sim_run,$(BUILD)/sha512_gate/tb.f,tb_sha512,$(SEED),$(BUILD)/sha512_gate/sim.log,+vectors=$(BUILD)/sha512_gate/vectors.txt)
