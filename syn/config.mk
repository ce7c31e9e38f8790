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
# The two largest units with macros routed better in a larger core at their
# second attempt (mub_rake clean instead of 203 violations).
ifneq ($(filter mub_acq mub_rake,$(DESIGN_NAME)),)
export CORE_UTILIZATION  = 30
endif

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.55

# The register-file macros have all 210 pins on one side edge in M4, 48 nm
# from their own M4 power straps, and the router leaves violations at that
# edge. A wider halo left more of them (830 instead of 96 in mub_rx at 6 um,
# 532 instead of 180 in mub_tx at 16 by 2 um), so 2 um stays.
export MACRO_PLACE_HALO  ?= 2 2

# ------------------------------------------------------------------------------
# Timing repair
# ------------------------------------------------------------------------------
# Hold is repaired to 5 ps (ASAP7 units) so that the extracted wires of the
# route do not take it below zero.
export HOLD_SLACK_MARGIN  ?= 5
export SETUP_SLACK_MARGIN ?= 0

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)layout_report.tcl)
