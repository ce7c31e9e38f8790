# =============================================================================
# synth.tcl : ASAP7 synthesis of one top at the slow corner
# =============================================================================

# Usage: gatesyn tools/synth.tcl TOP OUT_DIR SDC FILE_LIST..

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
if {[llength $argv] < 4} {
  puts stderr "synth.tcl: expected TOP OUT_DIR SDC FILE_LIST.."
  exit 1
}
set top        [lindex $argv 0]
set out_dir    [lindex $argv 1]
set sdc_file   [lindex $argv 2]
set file_lists [lrange $argv 3 end]
set threads    [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
# Nested -F lists are expanded here, each path taken from its own list's folder.
proc expand_list {path} {
  set base  [file dirname $path]
  set fh    [open $path r]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $fh] ""]
  close $fh
  set files {}
  set nested 0
  foreach word $words {
    if {$nested} {
      lappend files {*}[expand_list [file join $base $word]]
      set nested 0
    } elseif {$word eq "-F" || $word eq "-f"} {
      set nested 1
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      puts stderr "synth.tcl: option $word in $path is not handled"
      exit 1
    } else {
      lappend files [file normalize [file join $base $word]]
    }
  }
  return $files
}

set sources {}
foreach list $file_lists {
  foreach source [expand_list $list] {
    if {$source ni $sources} {
      lappend sources $source
    }
  }
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
# Standard cells go first because the first library sets the units (ps). The
# macros' own files use ns and are converted on reading.
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macro_libs {
  fakeregfile_128x64.lib
}
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty [file join $lib_dir $lib]
}

# Same cells as the platform's layout flow leaves out
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set_thread_count $threads
set_memory_limit 4096
set_design_rules -same_polarity
set_reset_inputs i_rst_n
read_rtl -top $top -ignore_assertions {*}$sources
link_design
read_sdc $sdc_file

# Buffer trees are built here rather than left to placement, so that the
# netlist's own timing holds its high-fanout nets.
set_layout_estimate -figures {hand_over 0 pin_trees 16}

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# A balanced build trades every spare ps for area and turns wide sums into
# ripple chains that end just at the clock by its own estimate, and the timer
# then finds them late. The speed goal keeps fast adders, so the worst paths
# left are the deep ones of the RTL.
#
# The layout targets also keep the inner stages, which guide the equivalence
# check and leave the netlist as it is.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -goal speed -stages $::env(SYNTH_STAGES)
} else {
  synthesize -goal speed
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
file mkdir $out_dir
set out [file join $out_dir $top]
set registers [all_registers]

write_netlist $out.v
report_results                          > $out.results.rpt
report_cell_usage                       > $out.cells.rpt
report_design_area                      > $out.area.rpt
report_memories                         > $out.memories.rpt
report_estimate -path_count 4           > $out.estimate.rpt
report_check_types -violators           > $out.drv.rpt
report_checks -as_given -path_count 100 > $out.setup.rpt
report_checks -as_given -path_count 200 -format end > $out.setup_ends.rpt
report_checks -as_given -path_count 100 -from $registers -to $registers \
  > $out.setup_internal.rpt

set fh [open $out.slack.rpt w]
puts $fh "worst slack [worst_slack -max -as_given]"
puts $fh "total negative slack [total_negative_slack -max -as_given]"
close $fh
