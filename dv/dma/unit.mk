# =============================================================================
# dv/dma/unit.mk : DMA unit testbench
# =============================================================================

DMA_SEED       ?= 5
DMA_GEN_FLAGS  := $(if $(filter 1,$(LONG)),--long,)

UNIT_TESTS += test-dma
.PHONY: test-dma
test-dma:
	mkdir -p $(BUILD)/dma
	$(PYTHON) dv/dma/gen_vectors.py --seed $(DMA_SEED) $(DMA_GEN_FLAGS) --out $(BUILD)/dma/vectors.txt
	$(call sim_run,dv/dma/tb_dma.f,tb_dma,$(SEED),$(BUILD)/dma/sim.log,+vectors=$(BUILD)/dma/vectors.txt)
	@tail -n 1 $(BUILD)/dma/sim.log
