# Setup and hold at each corner, and the routed state of every net, for the layout check
set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]
close $channel

proc append_line {report text} {
  set channel [open $report a]
  puts $channel $text
  close $channel
}

foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    append_line $report "== $corner $side worst"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1 >> $report
    append_line $report "== $corner $side violations"
    report_checks -corner $corner -path_delay $delay -format end -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max -0.0001 >> $report
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
append_line $report "== nets"
append_line $report "routed $routed"
append_line $report "unrouted $unrouted"
append_line $report "wiring faults [check_wiring]"
append_line $report "== end"
