# =============================================================================
# layout_report.tcl : routed unit's slack, size and open nets
# =============================================================================

# Sourced at the end of the flow's final report, with the extracted
# parasitics already read.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set die           [$block getDieArea]
set die_width     [expr {double([$die dx]) / $dbu}]
set die_height    [expr {double([$die dy]) / $dbu}]
set physical_only [find_physical_only_masters]

set cells  0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "BLOCK"} {
    incr macros
  } elseif {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
  }
}

# -----------------------------------------------------------------------------
# Nets without wires
# -----------------------------------------------------------------------------
set signal_nets 0
set open_nets   0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}

# -----------------------------------------------------------------------------
# Slack at each corner
# -----------------------------------------------------------------------------
set lines {}
lappend lines [list design $::env(DESIGN_NAME)]
lappend lines [list cells $cells]
lappend lines [list macros $macros]
lappend lines [list die_um [format "%.2f x %.2f" $die_width $die_height]]
lappend lines [list signal_nets $signal_nets]
lappend lines [list open_nets $open_nets]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst [sta::worst_slack -corner $corner -$delay]
    set total [sta::total_negative_slack -corner $corner -$delay]
    lappend lines [list ${check}_wns_$corner [format "%.1f" $worst]]
    lappend lines [list ${check}_tns_$corner [format "%.1f" $total]]
  }
  report_checks -corner $corner -path_delay max -group_path_count 10 -digits 1 \
    > $::env(REPORTS_DIR)/layout_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 10 -digits 1 \
    > $::env(REPORTS_DIR)/layout_hold_$corner.rpt
}

if {![info exists layout_summary_file]} {
  set layout_summary_file layout_summary.txt
}
set summary [open $::env(REPORTS_DIR)/$layout_summary_file w]
foreach line $lines {
  puts $summary [join $line " "]
}
close $summary
