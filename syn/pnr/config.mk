# Layout of one build, on top of the synthesis configuration

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Marks a unit build for syn/constraints.sdc, which then times the
# synchronized reset on rst_n instead of cutting it
export LMT_PNR_UNIT = 1

# Platform grid plus Metal5 stripes over the SRAM macros
export PDN_TCL = $(LMT_ROOT)/syn/pnr/pdn.tcl

# The platform's core ring is 16.5 um wide outside the core, so the core
# starts 20 um inside the die. A build gives either PNR_CORE_SIDE (a square
# core in microns, for small units and macro builds whose core would
# otherwise come out under 100 um or too tight around the macros) or
# PNR_UTILIZATION.
export CORE_MARGIN = 20
ifneq ($(PNR_CORE_SIDE),)
pnr_die_side := $(shell echo $$(($(PNR_CORE_SIDE) + 40)))
pnr_core_end := $(shell echo $$(($(PNR_CORE_SIDE) + 20)))
export DIE_AREA := 0 0 $(pnr_die_side) $(pnr_die_side)
export CORE_AREA := 20 20 $(pnr_core_end) $(pnr_core_end)
else
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION),40)
endif
export PLACE_DENSITY = $(or $(PNR_PLACE_DENSITY),0.60)

# halo around each macro, x and y in microns, where the default packs macros
# too tightly for their pins' wiring
ifneq ($(PNR_MACRO_HALO),)
export MACRO_PLACE_HALO = $(PNR_MACRO_HALO)
endif

# a build's own macro placement, a script in syn/pnr that places every macro
# before the flow's macro placer runs
ifneq ($(PNR_MACRO_PLACEMENT),)
export MACRO_PLACEMENT_TCL = $(LMT_ROOT)/syn/pnr/$(PNR_MACRO_PLACEMENT)
endif

# PNR_MAX_BUFFER_PERCENT raises the cap on the buffers that timing repair may
# insert, where hold repair needs more than the flow allows. PNR_MACRO_HOLD_MARGIN
# is the hold margin of the repair at the SRAM macros' pins, where it must be
# larger than the margin of every other endpoint (syn/pnr/hold_buffers.tcl).
ifneq ($(PNR_MAX_BUFFER_PERCENT)$(PNR_MACRO_HOLD_MARGIN),)
export PNR_MAX_BUFFER_PERCENT
export PNR_MACRO_HOLD_MARGIN
export PRE_CTS_TCL = $(LMT_ROOT)/syn/pnr/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(LMT_ROOT)/syn/pnr/hold_buffers.tcl
endif

# The platform takes 5 % off the capacity of every routing layer, and global
# routing keeps a net on Metal2 and Metal3 as long as they have room on that
# count, although detailed routing also needs Metal2 for the cells' pin vias.
# A build whose wiring piles up there while Metal4 and Metal5 stay empty
# takes more off the lower layers (PNR_LAYER_ADJUSTMENT, pairs of layer and
# fraction, for example "Metal2 0.6 Metal3 0.5").
ifneq ($(PNR_LAYER_ADJUSTMENT),)
export PNR_LAYER_ADJUSTMENT
export FASTROUTE_TCL = $(LMT_ROOT)/syn/pnr/layer_adjust.tcl
endif

# A build whose output ports need more hold than the flow's margin covers
# raises the margin (PNR_HOLD_SLACK_MARGIN): the repair after global routing
# sees the clock tree through estimated parasitics, which put it later than
# the extracted ones do, and an output port's hold check sees that in full.
ifneq ($(PNR_HOLD_SLACK_MARGIN),)
export HOLD_SLACK_MARGIN = $(PNR_HOLD_SLACK_MARGIN)
endif

# A build whose setup slack after global routing is within a few picoseconds
# of zero gives the repair a margin (PNR_SETUP_SLACK_MARGIN), so that the
# detailed route's parasitics do not take the last of it.
ifneq ($(PNR_SETUP_SLACK_MARGIN),)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_SLACK_MARGIN)
endif

# per-corner slack and unrouted nets, written after the final report
export POST_FINAL_REPORT_TCL = $(LMT_ROOT)/syn/pnr/final_checks.tcl
