# Worst slack and total negative slack of each corner, whether every net is routed and the
# worst paths, for scripts/pnr_report. The flow's own report gives the worst of both corners.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner {WC BC} {
  foreach {check flag} {setup -max hold -min} {
    set worst [worst_slack -corner $corner $flag]
    set total [total_negative_slack -corner $corner $flag]
    puts $corner_report [format "slack %s %s %.1f %.1f" $check $corner $worst $total]
  }
}
puts $corner_report "routed [design_is_routed]"
close $corner_report

report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1 \
  > $::env(REPORTS_DIR)/6_setup_WC.rpt
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1 \
  > $::env(REPORTS_DIR)/6_hold_BC.rpt

# Every endpoint that misses setup at WC, one line each, for tracing a miss to its ports.
report_checks -path_delay max -corner WC -group_path_count 1000 -endpoint_path_count 1 \
  -slack_max 0 -format end -digits 1 > $::env(REPORTS_DIR)/6_endpoints_WC.rpt
