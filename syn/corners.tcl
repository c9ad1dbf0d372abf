# ============================================================================
# corners.tcl : worst slack of each corner after layout
# ============================================================================

# The flow's own metrics give the worst slack over both corners, so setup
# and hold are taken again here per corner, each with its worst path.
set corner_report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner {WC BC} {
  foreach {min_max check} {max setup min hold} {
    set slack [sta::worst_slack -$min_max -corner $corner]
    puts $corner_report [format "%-3s %-3s %10.1f" $corner $min_max $slack]
    report_checks -path_delay $min_max -scenes $corner -format full_clock_expanded \
      > $::env(REPORTS_DIR)/6_${check}_[string tolower $corner].rpt
  }
}
close $corner_report
