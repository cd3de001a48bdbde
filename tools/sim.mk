# =============================================================================
# tools/sim.mk : simulator and synthesis commands used by the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
SIM_EXE        ?= poppy
SIM_FLAGS      ?= --timescale 1ns/1ps

# Netlists run on the cell models' function alone, without their specify
# blocks, so every register starts unknown and no timing check fires.
GATE_SIM_FLAGS ?= --timescale 1ns/1ps -nospecify

# $(call sim_run,FILE_LIST,TOP,SEED,LOG,PLUSARGS)
# Compiles and runs one bench, then judges its log: every failed case must be in
# the known-issues list, and a run without the closing line fails.
sim_run = rc=0; $(SIM_EXE) sim $(SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(5) > $(4) 2>&1 || rc=$$?; \
          python3 tools/check_sim_log.py --log $(4) --bench $(2) --rc $$rc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYN_EXE        ?= gatesyn

# -----------------------------------------------------------------------------
# Tool presence
# -----------------------------------------------------------------------------
TOOLS_NEEDED   ?= $(SIM_EXE) gatesyn verilator slang

.PHONY: tools-check
tools-check:
	@for tool in $(TOOLS_NEEDED); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
