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
# Hold is repaired with 25 ps in hand. The routed hold slack came out up to
# 11 ps below the global-route estimate that the repair works from.
export HOLD_SLACK_MARGIN   = 25

# The whole engine at its reduced size was laid out with 20 ps in hand, the
# margin at which its hold at the fast corner was met.
ifeq ($(DESIGN_NAME),ipk_top)
export HOLD_SLACK_MARGIN   = 20
endif

export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/pnr/signoff.tcl

# The root-of-trust port drives 864 outputs from a shallow clock tree, and
# each needs hold buffers up to the 120 ps of its minimum delay. With 25 ps in
# hand the repair reaches its buffer limit and leaves hold 25 ps short, so this
# unit takes 15 ps, with which the repair after global routing stays within it.
ifeq ($(DESIGN_NAME),ipk_rot_regs)
export HOLD_SLACK_MARGIN   = 15
endif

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

# At 40% the operand memory's 32 macros spread over a core 200 um wide, and
# its layout ended with one pin over its slew limit, so it is placed at 55%.
ifeq ($(DESIGN_NAME),ipk_opmem)
export CORE_UTILIZATION    = 55
endif
