# Worst setup and hold slack at each corner, after the flow's final report

set corner_file $::env(REPORTS_DIR)/6_corner_slack.rpt
file delete $corner_file
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $corner_file a]
    puts $channel "corner $corner $check"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only >> $corner_file
  }
}
