# Layout sign-off figures

set signoff_report [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set handle [open $signoff_report w]

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets $unrouted"
close $handle

# Write the worst slack of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $signoff_report a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -corner $corner -path_delay $delay -format slack_only >> $signoff_report
  }
}
