# CORNER SLACK
# The flow's own reports give the worst slack over both corners together, so
# the worst setup and hold path of each corner is reported here.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set report [open $corner_report w]
close $report
foreach corner $::env(CORNERS) {
  set report [open $corner_report a]
  puts $report "corner $corner"
  close $report
  report_checks -path_delay max -corner $corner -format end -digits 2 >> $corner_report
  report_checks -path_delay min -corner $corner -format end -digits 2 >> $corner_report
}

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set report [open $corner_report a]
puts $report "unrouted nets $unrouted"
close $report
