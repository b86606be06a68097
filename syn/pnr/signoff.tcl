# Final checks after extraction, read by syn/pnr/report.py: worst setup and
# hold slack per corner and the signal nets that carry no routed wire
set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set hold [sta::format_time [sta::worst_slack_scene $scene min] 1]
  puts $out "corner $corner setup $setup hold $hold"
  set paths $::env(REPORTS_DIR)/6_paths_$corner.rpt
  report_checks -path_delay max -scenes $corner -format full > $paths
  report_checks -path_delay min -scenes $corner -format full >> $paths
}

# A net with pins on two or more instances or ports needs a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts $out "unrouted net [$net getName]"
  }
}
puts $out "unrouted nets $unrouted"
close $out
