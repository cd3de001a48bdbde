# =============================================================================
# dv/gate/unit.mk : engine netlist under the reset and top-level benches
# =============================================================================

GATE_BUILD   := $(BUILD)/gate
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SCRIPTS ?= top_desc_error top_irq

# Netlist, RAM models and cell models, then the benches
GATE_MODELS   = rtl/ipk_pkg.sv $(GATE_NETLIST) $(shell cat syn/ram_models.f) \
                $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
GATE_TB_RESET = dv/top/ipk_tb_lite_master.sv dv/gate/tb_gate.sv
GATE_TB_TOP   = dv/gate/ipk_tb_gate_mem.sv $(shell grep -v '^[-+]' dv/top/tb_top.f)

.PHONY: test-gate test-gate-rtl

# The netlist of make synth starts from X. The reset bench checks every
# control output, and the top-level bench runs scripts without fault injection.
test-gate: SIM_FLAGS = $(GATE_SIM_FLAGS)
test-gate:
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST), run make synth first"; exit 1; }
	mkdir -p $(GATE_BUILD)
	printf '%s\n' $(GATE_MODELS) $(GATE_TB_RESET) > $(GATE_BUILD)/reset.f
	printf '%s\n' $(GATE_MODELS) $(GATE_TB_TOP) > $(GATE_BUILD)/top.f
	printf 'dv/tests/cases/%s.txt\n' $(GATE_SCRIPTS) > $(GATE_BUILD)/scripts.txt
	$(call sim_run,$(GATE_BUILD)/reset.f,tb_gate,$(SEED),$(GATE_BUILD)/reset.log,)
	$(call sim_run,$(GATE_BUILD)/top.f,tb_top,$(SEED),$(GATE_BUILD)/top.log,+scripts=$(GATE_BUILD)/scripts.txt)

# The reset bench on the RTL, to tell a bench fault from a netlist fault
test-gate-rtl:
	mkdir -p $(GATE_BUILD)
	printf '%s\n' -f $(RTL_LIST) $(GATE_TB_RESET) > $(GATE_BUILD)/rtl.f
	$(call sim_run,$(GATE_BUILD)/rtl.f,tb_gate,$(SEED),$(GATE_BUILD)/rtl.log,)
