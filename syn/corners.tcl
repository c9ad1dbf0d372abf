# ============================================================================
# corners.tcl : worst slack of each corner after layout
# ============================================================================

# The flow's own metrics give the worst slack over both corners, so setup
# and hold are taken again here per corner.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner {WC BC} {
  foreach min_max {max min} {
    set slack [sta::worst_slack -$min_max -corner $corner]
    puts $corner_report [format "%-3s %-3s %10.1f" $corner $min_max $slack]
  }
}
close $corner_report

report_checks -path_delay max -scenes WC -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_setup_wc.rpt
report_checks -path_delay min -scenes BC -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_hold_bc.rpt
