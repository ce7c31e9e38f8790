# =============================================================================
# layout_estimate.tcl : slack of a route that did not close
# =============================================================================

# Extraction refuses a route with shorts, so a unit whose route did not close
# is timed on wires estimated from its placement. These figures stand apart
# from those of a finished layout.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]
source $::env(PLATFORM_DIR)/setRC.tcl
estimate_parasitics -placement

set layout_summary_file layout_estimate.txt
source [file join [file dirname [info script]] layout_report.tcl]
