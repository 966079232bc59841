# PER-CORNER TIMING
# The stock final report takes the worst of both corners, so setup and hold
# at each corner and the unconstrained endpoints are written here on the
# extracted layout.
set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]
close $channel

foreach {check corner} {max WC max BC min BC min WC} {
  set channel [open $report a]
  puts $channel "CHECK $check $corner"
  close $channel
  report_checks -path_delay $check -scenes $corner -format slack_only >> $report
  report_checks -path_delay $check -scenes $corner -slack_max 0 -group_path_count 100000 \
    -endpoint_path_count 1 -format end >> $report
}

set channel [open $report a]
puts $channel "CHECK unconstrained"
close $channel
check_setup -verbose -unconstrained_endpoints >> $report

set channel [open $report a]
puts $channel "CHECK end"
close $channel
