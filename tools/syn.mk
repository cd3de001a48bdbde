# =============================================================================
# tools/syn.mk : elaboration check and synthesis runs
# =============================================================================

ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS  ?= $(addprefix $(ASAP7_LIB_DIR)/, \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
SYN_THREADS    ?= 8
SYN_UNIT       ?= ipk_mont_pe

# -----------------------------------------------------------------------------
# Elaboration check: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	gatesyn lint --top $(TOP) --rules chip --no-latches -f $(RTL_LIST) \
	  > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	tail -n 5 $(BUILD)/elab/elab.log

# -----------------------------------------------------------------------------
# Synthesis at the slow corner
# -----------------------------------------------------------------------------
synth:
	mkdir -p $(BUILD)/synth
	gatesyn --top $(TOP) $(addprefix --lib ,$(ASAP7_SS_LIBS)) --sdc syn/ipk.sdc \
	  --threads $(SYN_THREADS) --same-polarity --stat $(BUILD)/synth/$(TOP).stat \
	  -o $(BUILD)/synth/$(TOP).v -f $(RTL_LIST) > $(BUILD)/synth/$(TOP).log 2>&1 \
	  || { tail -n 40 $(BUILD)/synth/$(TOP).log; exit 1; }
	grep -E 'FLOW-04[0-2]' $(BUILD)/synth/$(TOP).log

synth-unit:
	$(MAKE) synth TOP=$(SYN_UNIT)
