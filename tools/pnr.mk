# =============================================================================
# tools/pnr.mk : layout of the units with laypnr
# =============================================================================

PNR_EXE        ?= laypnr
PNR_UNIT       ?= ipk_rot_regs
PNR_UNITS      ?= ipk_opmem ipk_keystore ipk_wrr_arb ipk_qmgr ipk_cmpl ipk_dma \
                  ipk_host_regs ipk_rot_regs ipk_entropy ipk_thread ipk_mul64 \
                  ipk_seq ipk_ucode_rom ipk_alu ipk_mont_pe ipk_mont_array
PNR_CORES      ?= 3
PNR_PARAMS      = $(PNR_PARAMS_$(PNR_UNIT))
PNR_DIR         = $(BUILD)/synth_pnr/$(PNR_UNIT)
PNR_REPORTS     = $(PNR_DIR)/reports/asap7/$(PNR_UNIT)/base
PNR_SUMMARY    ?=

# Reduced sizes
# The PE and the array are past 40,000 cells at the engine's parameters, so
# they are laid out narrower and, for the array, with fewer PEs.
PNR_PARAMS_ipk_mont_pe    = WORD_W=32
PNR_PARAMS_ipk_mont_array = WORD_W=16 NUM_PE=4

# The whole engine keeps its word width and has two PEs in place of sixteen.
PNR_PARAMS_ipk_top        = NUM_PE=2

PNR_HEADER     := printf '%-16s %8s %9s %9s %9s %9s %5s %8s %6s\n' \
                    unit cells setup_wc hold_wc setup_bc hold_bc drc unrouted min

.PHONY: pnr pnr-unit

# The stock flow runs with laypnr in place of openroad and takes the netlist
# of synth-unit, so its own synthesis step only copies that netlist. The run
# time covers the flow alone.
pnr-unit:
	$(MAKE) synth-unit SYN_UNIT=$(PNR_UNIT) SYN_PARAMS="$(PNR_PARAMS)"
	rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR)
	@start=$$(date +%s); \
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
	  DESIGN_NAME=$(PNR_UNIT) WORK_HOME=$(abspath $(PNR_DIR)) \
	  OPENROAD_EXE=$(shell command -v $(PNR_EXE)) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_DIR)/flow.log 2>&1; \
	status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/runtime.txt; \
	if [ $$status -ne 0 ]; then tail -n 40 $(PNR_DIR)/flow.log; fi; \
	$(PNR_HEADER); \
	python3 tools/pnr_summary.py $(PNR_UNIT) $(PNR_REPORTS) --runtime $(PNR_DIR)/runtime.txt \
	  $(if $(PNR_SUMMARY),--summary $(PNR_SUMMARY)) && [ $$status -eq 0 ]

# Every unit is laid out and its routed netlist checked against the RTL, one
# unit after the other. The target fails at the end if any of them failed.
pnr:
	@mkdir -p $(BUILD)/synth_pnr
	@$(PNR_HEADER) | tee $(BUILD)/synth_pnr/summary.txt
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit \
	    PNR_SUMMARY=$(abspath $(BUILD)/synth_pnr/summary.txt) \
	    > $(BUILD)/synth_pnr/$$unit.log 2>&1 || failed="$$failed $$unit"; \
	  tail -n 1 $(BUILD)/synth_pnr/summary.txt; \
	  $(MAKE) --no-print-directory eq-unit EQ_UNIT=$$unit EQ_NEED_ROUTED=1 \
	    > $(BUILD)/synth_pnr/$$unit.eq.log 2>&1 || failed="$$failed $$unit(equivalence)"; \
	  tail -n 2 $(BUILD)/synth_pnr/$$unit.eq.log; \
	done; \
	if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi
