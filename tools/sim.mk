# =============================================================================
# tools/sim.mk : simulator and synthesis commands used by the Makefile
# =============================================================================

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
SIM            ?= poppy sim
SIM_FLAGS      ?= --timescale 1ns/1ps

# Coverage build of the same benches
COV_SIM        ?= verilator
COV_FLAGS      ?= --binary --timing --assert -Wno-fatal --coverage-line --coverage-toggle --x-assign unique --x-initial unique

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYN            ?= gatesyn
