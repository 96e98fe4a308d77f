# worst slack per corner and routing state of the final layout, read by scripts/pnr_report.py
set report [open $::env(REPORTS_DIR)/6_layout.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    puts $report [format "slack %s %s %.2f" $corner $check [sta::worst_slack -corner $corner $min_max]]
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report

# worst path per corner and check, for failing-path cases
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -corner $corner -path_delay $min_max -format full_clock_expanded \
      -fields {fanout} >> $::env(REPORTS_DIR)/6_layout_paths.rpt
  }
}
