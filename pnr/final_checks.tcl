# Final timing per corner after extraction, and nets left without wires

set corner_reports $::env(REPORTS_DIR)
file delete $corner_reports/6_corners.rpt $corner_reports/6_corner_paths.rpt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set label "$corner [dict get {max setup min hold} $delay]"
    set channel [open $corner_reports/6_corners.rpt a]
    puts $channel "== worst $label"
    close $channel
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1 \
      -sort_by_slack >> $corner_reports/6_corners.rpt
    set channel [open $corner_reports/6_corners.rpt a]
    puts $channel "== failing $label"
    close $channel
    report_checks -path_delay $delay -corner $corner -format end -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0 >> $corner_reports/6_corners.rpt
    report_checks -path_delay $delay -corner $corner -format full -group_path_count 1 \
      -fields {fanout} >> $corner_reports/6_corner_paths.rpt
  }
}
# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set channel [open $corner_reports/6_corners.rpt a]
puts $channel "== unrouted nets $unrouted"
puts $channel "== end"
close $channel
