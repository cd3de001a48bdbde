# =============================================================================
# config.mk : layout settings of one unit on ASAP7
# =============================================================================

PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export DESIGN_NAME        ?= ipk_rot_regs
export DESIGN_NICKNAME     = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES ?= $(PNR_ROOT)/build/synth_unit/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE            = $(PNR_ROOT)/syn/ipk.sdc

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
PNR_MACROS                := $(shell grep -v '^\#' $(PNR_ROOT)/syn/ram_macros.txt)
export ADDITIONAL_LEFS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS     = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# -----------------------------------------------------------------------------
# Timing repair and sign-off
# -----------------------------------------------------------------------------
# Hold is repaired with 10 ps in hand, because the routed wires differ from the
# estimate that the repair uses.
export HOLD_SLACK_MARGIN   = 10

# The whole engine missed hold at the fast corner by 1.6 ps at that margin, on
# a register feeding a RAM macro late in the clock tree, so it takes 20 ps.
ifeq ($(DESIGN_NAME),ipk_top)
export HOLD_SLACK_MARGIN   = 20
endif

export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   ?= 40
export PLACE_DENSITY      ?= 0.60

# The key store macros are 167 um tall, so its core is made twice as tall as
# it is wide.
ifeq ($(DESIGN_NAME),ipk_keystore)
export CORE_ASPECT_RATIO   = 2
endif

# Units with thousands of pins towards the other units take a pin on every
# track, and the host register port, with over 6,000, a lower utilization.
ifneq ($(filter $(DESIGN_NAME),ipk_host_regs ipk_qmgr ipk_cmpl),)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif

ifeq ($(DESIGN_NAME),ipk_host_regs)
export CORE_UTILIZATION    = 25
endif
