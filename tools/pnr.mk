# =============================================================================
# tools/pnr.mk : layout of one unit with laypnr
# =============================================================================

PNR_EXE        ?= laypnr
PNR_UNIT       ?= ipk_rot_regs
PNR_CORES      ?= 2
PNR_DIR         = $(BUILD)/synth_pnr/$(PNR_UNIT)

.PHONY: pnr-unit

# The stock flow runs with laypnr in place of openroad and takes the netlist
# of synth-unit, so its own synthesis step only copies that netlist.
pnr-unit:
	$(MAKE) synth-unit SYN_UNIT=$(PNR_UNIT)
	mkdir -p $(PNR_DIR)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath pnr/config.mk) \
	  DESIGN_NAME=$(PNR_UNIT) WORK_HOME=$(abspath $(PNR_DIR)) \
	  OPENROAD_EXE=$(shell command -v $(PNR_EXE)) NUM_CORES=$(PNR_CORES) \
	  > $(PNR_DIR)/flow.log 2>&1 || { tail -n 40 $(PNR_DIR)/flow.log; exit 1; }
	sh tools/pnr_summary.sh $(PNR_UNIT) $(PNR_DIR)/reports/asap7/$(PNR_UNIT)/base
