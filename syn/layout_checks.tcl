# Slack at each corner and nets left without wires, for the layout summary,
# timed on the extracted parasitics of the final report

set report [open $::env(REPORTS_DIR)/6_layout_checks.rpt w]

foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [worst_slack -max -corner $corner]"
  puts $report "hold_slack $corner [worst_slack -min -corner $corner]"
}

set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

close $report
