# =============================================================================
# tools/eq.mk : equivalence of unit netlists with eqcheck
# =============================================================================

EQ_UNIT        ?= ipk_rot_regs
EQ_NEED_ROUTED ?= 0
EQ_PARAMS      ?= $(PNR_PARAMS_$(EQ_UNIT))
EQ_DIR          = $(BUILD)/synth_eq/$(EQ_UNIT)
EQ_ROUTED       = $(BUILD)/synth_pnr/$(EQ_UNIT)/results/asap7/$(EQ_UNIT)/base/6_final.v
EQ_LIBS         = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
EQ_BUDGET      ?= $(or $(EQ_BUDGET_$(EQ_UNIT)),1200)
EQ_THREADS     ?= $(EQ_THREADS_$(EQ_UNIT))
EQ_LIB_LIST     = [$(subst $(eval) ,$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]
comma          := ,

# $(call eq_job,NETLIST,JOB)
eq_job = printf '%s\n' \
           "input_paths:" \
           "  - ['out/ref.v', 'out/ref.v.boxes']" \
           "  - ['out/$(1)', 'out/ref.v.boxes']" \
           "verilog_design1_top: '$(EQ_UNIT)'" \
           "verilog_design2_top: '$(EQ_UNIT)'" \
           "liberty_files: $(EQ_LIB_LIST)" \
           "mode: replace" \
           "golden_x: free" \
           "coarse_cells: true" \
           "clock: ['i_clk']" \
           "hints: ['out/stages']" \
           $(if $(EQ_THREADS),"threads: $(EQ_THREADS)") \
           "budget_wall_s: $(EQ_BUDGET)" > $(EQ_DIR)/$(2)

# The whole engine at two PEs holds about 400,000 cells, and one check of its
# synthesized netlist did not end within the 1,200 s that the units take.
EQ_BUDGET_ipk_top  = 3600
EQ_THREADS_ipk_top = 4

.PHONY: eq-unit

# eqcheck refuses inputs in its working folder, so they lie one folder below.
# The routed netlist is checked too where pnr-unit has left one, and its
# absence fails the target with EQ_NEED_ROUTED=1.
eq-unit:
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/out
	SYN_STAGES=$(abspath $(EQ_DIR))/out/stages SYN_PARAMS="$(EQ_PARAMS)" \
	  gatesyn tools/synth.tcl $(EQ_UNIT) $(RTL_LIST) $(SYN_SDC) $(abspath $(EQ_DIR))/out \
	  $(SYN_EFFORT) $(SYN_THREADS) $(EQ_LIBS) > $(EQ_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(EQ_DIR)/synth.log; exit 1; }
	gatesyn ref --top $(EQ_UNIT) $(addprefix --lib ,$(EQ_LIBS)) -D IPK_RAM_MACROS \
	  $(addprefix -G ,$(EQ_PARAMS)) \
	  -o $(EQ_DIR)/out/ref.v --findings $(EQ_DIR)/out/ref.findings -f $(RTL_LIST) \
	  > $(EQ_DIR)/ref.log 2>&1 || { tail -n 20 $(EQ_DIR)/ref.log; exit 1; }
	$(call eq_job,$(EQ_UNIT).v,synth.yaml)
	cd $(EQ_DIR) && eqcheck --config synth.yaml > synth_eq.log 2>&1 \
	  || { tail -n 5 synth_eq.log; exit 1; }
	@echo "$(EQ_UNIT): synthesized netlist equivalent to the RTL"
	@if [ -f $(EQ_ROUTED) ]; then \
	  cp $(EQ_ROUTED) $(EQ_DIR)/out/routed.v && \
	  $(call eq_job,routed.v,routed.yaml) && \
	  cd $(EQ_DIR) && eqcheck --config routed.yaml > routed_eq.log 2>&1 \
	  || { tail -n 5 routed_eq.log; exit 1; }; \
	  echo "$(EQ_UNIT): routed netlist equivalent to the RTL"; \
	elif [ "$(EQ_NEED_ROUTED)" = 1 ]; then \
	  echo "$(EQ_UNIT): no routed netlist"; exit 1; \
	else \
	  echo "$(EQ_UNIT): no routed netlist, not checked"; \
	fi
