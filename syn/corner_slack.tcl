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

# Every port but the clock must carry a minimum and a maximum delay, every
# register must see the clock, and every endpoint must be timed. The check
# prints findings only, so the report of a clean layout is empty.
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops \
  > $::env(REPORTS_DIR)/6_constraints.rpt
