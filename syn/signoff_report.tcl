# =============================================================================
# signoff_report.tcl : slack, clock insertion and unrouted nets
# =============================================================================

set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff      [open $signoff_file w]

# Slack per corner
foreach corner $::env(CORNERS) {
  puts $signoff [format "corner %s setup_slack %.3f hold_slack %.3f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $signoff "unrouted_net [$net getName]"
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted"
close $signoff

# Clock insertion at the register clock pins per corner
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner \
    > [file join $::env(REPORTS_DIR) 6_clock_latency_$corner.rpt]
}

# Worst paths per corner for the designers
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end \
    > [file join $::env(REPORTS_DIR) 6_setup_$corner.rpt]
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end \
    > [file join $::env(REPORTS_DIR) 6_hold_$corner.rpt]
  report_checks -path_delay max -corner $corner -fields {slew cap fanout} \
    > [file join $::env(REPORTS_DIR) 6_worst_path_$corner.rpt]
}
