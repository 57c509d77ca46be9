# ============================================================================
# corners.tcl
# Worst setup and hold paths at each corner
# ============================================================================

set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set ruler_double [string repeat = 74]
set ruler_single [string repeat - 74]
file delete -force $corner_report

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set channel [open $corner_report a]
    puts $channel "\n$ruler_double\nfinish $check $corner\n$ruler_single"
    close $channel
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack >> $corner_report
  }
}
