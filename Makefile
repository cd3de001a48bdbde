# =============================================================================
# Makefile : lint, test, elab and mutant targets of the engine
# =============================================================================

include tools/sim.mk

BUILD      ?= build
PYTHON     ?= python3
SEED       ?= 1
LONG       ?= 0

UNIT_TESTS :=

-include $(sort $(wildcard dv/*/unit.mk))

.PHONY: all test lint elab mutants clean
all: lint test elab

test: $(UNIT_TESTS)

clean:
	rm -rf $(BUILD)
