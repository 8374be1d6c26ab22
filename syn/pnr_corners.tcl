# PER-CORNER SLACK
# The finish report gives the worst path over both corners only, so each
# corner is reported again here, after extraction, for the layout summary.
# The asynchronous group holds the recovery and removal checks of the reset.
set corner_report $::env(REPORTS_DIR)/6_finish_corners.rpt
close [open $corner_report w]

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set report_channel [open $corner_report a]
    puts $report_channel "\nCRB_CORNER $corner $delay"
    close $report_channel
    report_checks -scenes $corner -path_delay $delay -format end \
      -group_path_count 1 -digits 2 >> $corner_report
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 \
      -fields {slew cap fanout} -digits 2 >> $corner_report
  }
}

# CLOCK ARRIVAL
# The input delays of the SDC assume the earliest and latest clock arrival
# of the laid-out units, so each unit's own arrival is reported beside them.
set latency_report $::env(REPORTS_DIR)/6_finish_latency.rpt
close [open $latency_report w]
foreach corner $::env(CORNERS) {
  set report_channel [open $latency_report a]
  puts $report_channel "\nCRB_LATENCY $corner"
  close $report_channel
  report_clock_latency -scenes $corner -digits 2 >> $latency_report
}
