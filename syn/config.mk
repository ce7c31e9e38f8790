# ==============================================================================
# config.mk : layout flow settings for each unit on ASAP7
# ==============================================================================

# The unit's top (DESIGN_NAME) and its gate netlist (SYNTH_NETLIST_FILES) are
# given on the command line, so every unit is laid out from this one file.

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME     ?= mub_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export VERILOG_FILES    = $(SYNTH_NETLIST_FILES)
export SDC_FILE         = $(abspath $(SYN_DIR)mub_top.sdc)

# ------------------------------------------------------------------------------
# Corners and memory macros
# ------------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY  = fake.*

export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ------------------------------------------------------------------------------
# Floorplan and placement
# ------------------------------------------------------------------------------
# A unit with register-file macros has a fixed die, the one that its core
# utilization gave before, so that the macro positions of its placement file
# hold. syn/macro_placement.py reads the cores below and writes the files.
DIE_mub_rx    = 0 0 109.317 109.317
CORE_mub_rx   = 2.052 2.160 107.298 107.190
DIE_mub_tx    = 0 0 122.456 122.456
CORE_mub_tx   = 2.052 2.160 120.420 120.420
DIE_mub_cir   = 0 0 180.703 180.703
CORE_mub_cir  = 2.052 2.160 178.686 178.470
DIE_mub_acq   = 0 0 224.099 224.099
CORE_mub_acq  = 2.052 2.160 222.048 221.940
DIE_mub_rake  = 0 0 233.342 233.342
CORE_mub_rake = 2.052 2.160 231.336 231.120

ifneq ($(DIE_$(DESIGN_NAME)),)
export DIE_AREA            = $(DIE_$(DESIGN_NAME))
export CORE_AREA           = $(CORE_$(DESIGN_NAME))
export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)$(DESIGN_NAME)_macros.tcl)

# The macro columns stand with their backs on the left and right core edges,
# so the ports go to the top and bottom edges.
export PLACE_PINS_ARGS     = -exclude left:* -exclude right:*
else
export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO  ?= 1
export CORE_MARGIN        ?= 2
endif

export PLACE_DENSITY      ?= 0.55

# The hold buffers of mub_rake crowd the rows beside its top left macro, where
# the router ran out of tracks. Padding spreads them, one site on each side of
# every cell in global placement and two in detailed placement, which also
# places the hold buffers. Two sites in global placement as well stopped the
# hold repair at its buffer limit.
ifeq ($(DESIGN_NAME),mub_rake)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 2
endif

# The placement files give each macro a halo of 2 um on its pin side alone.
# This halo serves only a macro that is left to the flow's placer.
export MACRO_PLACE_HALO   ?= 2 2

# ------------------------------------------------------------------------------
# Timing repair
# ------------------------------------------------------------------------------
# Hold is repaired to 5 ps (ASAP7 units) so that the extracted wires of the
# route do not take it below zero.
export HOLD_SLACK_MARGIN  ?= 5
export SETUP_SLACK_MARGIN ?= 0

# ------------------------------------------------------------------------------
# Routing
# ------------------------------------------------------------------------------
# The router's seed. With seed 1 the route of mub_acq left two M5 end-of-line
# violations at one macro pin edge, and seed 2 routed it clean.
export OR_SEED ?= 1
ifeq ($(DESIGN_NAME),mub_acq)
export OR_SEED = 2
endif

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)layout_report.tcl)
