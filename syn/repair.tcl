# ============================================================================
# repair.tcl : timing repair limits of the layout flow
# ============================================================================

# Every data pin of the fakeram macros has a 50 ps hold time, so hold repair
# on wide macro write data needs more buffers than the flow's default limit
# of 20 % of the instances. The limit is raised here and the hold
# requirement is left as the libraries give it.
if {[llength [info procs frc_stock_repair_timing_helper]] == 0} {
  rename repair_timing_helper frc_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    frc_stock_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
