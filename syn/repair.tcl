# ============================================================================
# repair.tcl : placement and repair limits of the layout flow
# ============================================================================

# Hold buffer limit
# Every data pin of the fakeram macros has a 50 ps hold time, so hold repair
# on wide macro write data needs more buffers than the flow's default limit
# of 20 % of the instances. The limit is raised here and the hold
# requirement is left as the libraries give it.
#
# Hold target after extraction
# Hold is repaired on estimated parasitics, and the wires extracted after
# detailed routing are faster. A chain of hold buffers loses 3 to 12 % of
# its delay (about 6 % typical), so repair sees every early data delay
# derated to 90 % and inserts that much more delay. The derate is removed
# after each repair, so reports and later stages time the paths as they
# are.
set ::frc_hold_repair_derate 0.90

if {[llength [info procs repair_timing_helper]] == 1
    && [llength [info procs frc_stock_repair_timing_helper]] == 0} {
  rename repair_timing_helper frc_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    set_timing_derate -early -data $::frc_hold_repair_derate
    catch {
      frc_stock_repair_timing_helper {*}$args -max_buffer_percent 60
    } result options
    unset_timing_derate
    if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
      source $::env(PLATFORM_DIR)/derate.tcl
    }
    return -options $options $result
  }
}

# Legalizer reach
# Macros packed halo to halo can enclose the pins on one of their sides.
# Tie cells and hold buffers on those pins then sit more than 100 rows from
# a free row, beyond the legalizer's default reach, so every legalization
# is given a wider one.
if {[llength [info procs frc_stock_detailed_placement]] == 0} {
  rename detailed_placement frc_stock_detailed_placement
  proc detailed_placement {args} {
    if {[lsearch -exact $args -max_displacement] < 0} {
      lappend args -max_displacement {2000 500}
    }
    uplevel 1 [list frc_stock_detailed_placement {*}$args]
  }
}
