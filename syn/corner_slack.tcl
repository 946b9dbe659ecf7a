set corner_report $::env(REPORTS_DIR)/6_corners.rpt
close [open $corner_report w]

# The finish metrics give only the worst slack over all corners
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set handle [open $corner_report a]
    puts $handle "corner $corner $check"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only >> $corner_report
  }
}
