# worst slack of each corner and nets left without wires
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $report [format "setup %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold %s %.2f" $corner [worst_slack -min -corner $corner]]
}

set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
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
puts $report "nets $signal_nets"
puts $report "unrouted $unrouted_nets"
close $report
