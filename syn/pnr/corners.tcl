# Slack per corner and unrouted nets of the final layout
set report [file join $::env(REPORTS_DIR) 6_czf_corners.rpt]
set handle [open $report w]

# Write the worst setup and hold slack of each corner in picoseconds
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts $handle [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Count signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $handle "unrouted $unrouted"

# Count the macros
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}
puts $handle "macros $macros"
close $handle

# Keep the worst paths of each corner beside the summary
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -format full_clock_expanded -digits 1 \
    > [file join $::env(REPORTS_DIR) 6_czf_setup_$corner.rpt]
  report_checks -path_delay min -scenes $corner -format full_clock_expanded -digits 1 \
    > [file join $::env(REPORTS_DIR) 6_czf_hold_$corner.rpt]
}

# Keep the clock insertion delay of each corner
foreach corner $::env(CORNERS) {
  report_clock_latency -clock clk -scenes $corner -digits 1 \
    > [file join $::env(REPORTS_DIR) 6_czf_latency_$corner.rpt]
}
