# Worst setup and hold slack at each corner, and nets left without wires
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # A search for one path per group can miss a path under a minimum or
    # maximum delay exception, so the figure is OpenSTA's own worst slack
    puts $report "$corner $check slack [sta::format_time [sta::worst_slack -corner $corner -$delay] 1] ps"
  }
}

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
puts $report "unrouted nets $unrouted"
close $report

# FAILING ENDPOINTS
close [open $::env(REPORTS_DIR)/6_failing.rpt w]
foreach corner $::env(CORNERS) {
  report_checks -path_delay min_max -corner $corner -slack_max 0 -group_path_count 20 \
      -format end >> $::env(REPORTS_DIR)/6_failing.rpt
}
