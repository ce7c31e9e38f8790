# =============================================================================
# synth_timing.tcl : slow-corner setup and hold of a netlist
# =============================================================================

# Usage: TIMING_TOP=.. TIMING_NETLIST=.. TIMING_SDC=.. TIMING_OUT=prefix \
#          laypnr -exit tools/synth_timing.tcl
# Synthesis does not time hold, so the router's timer times both checks here.

foreach name {TIMING_TOP TIMING_NETLIST TIMING_SDC TIMING_OUT} {
  if {![info exists ::env($name)]} {
    puts stderr "synth_timing.tcl: $name is not set"
    exit 1
  }
}
set top     $::env(TIMING_TOP)
set netlist $::env(TIMING_NETLIST)
set sdc     $::env(TIMING_SDC)
set out     $::env(TIMING_OUT)

# -----------------------------------------------------------------------------
# Slow corner libraries
# -----------------------------------------------------------------------------
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeregfile_128x64.lib
} {
  read_liberty [file join $lib_dir $lib]
}

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------
read_verilog $netlist
link_design $top
read_sdc $sdc

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 20 -digits 1 > $out.sta_setup.rpt
report_checks -path_delay min -group_path_count 20 -digits 1 > $out.sta_hold.rpt
report_check_types -max_slew -max_capacitance -violators -digits 1 > $out.sta_drv.rpt

set setup_wns [sta::worst_slack -max]
set setup_tns [sta::total_negative_slack -max]
set hold_wns  [sta::worst_slack -min]
set hold_tns  [sta::total_negative_slack -min]
set fh [open $out.sta_summary w]
puts $fh [format "%s sta setup WNS %.1f ps TNS %.1f ps hold WNS %.1f ps TNS %.1f ps" \
  $top $setup_wns $setup_tns $hold_wns $hold_tns]
close $fh
