# ============================================================================
# sta.tcl : pre-placement timing of the synthesized netlist
# ============================================================================

# Inputs come from the environment, set by syn/synth.sh.
set netlist  $::env(FRC_NETLIST)
set sdc_file $::env(FRC_SDC)
set wc_libs  $::env(FRC_WC_LIBS)
set bc_libs  $::env(FRC_BC_LIBS)
set top      frc_top
if {[info exists ::env(FRC_TOP)]} {
  set top $::env(FRC_TOP)
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
define_corners WC BC
foreach lib $wc_libs {
  read_liberty -corner WC $lib
}
foreach lib $bc_libs {
  read_liberty -corner BC $lib
}
read_verilog $netlist

# This OpenSTA makes a black box of every missing module unless told not
# to, so black boxes are allowed only when the run asks for them.
set black_boxes 0
if {[info exists ::env(FRC_BLACK_BOXES)]} {
  set black_boxes $::env(FRC_BLACK_BOXES)
}
if {$black_boxes} {
  puts "FRC_BLACK_BOXES allowed"
  set linked [link_design $top]
} else {
  set linked [link_design -no_black_boxes $top]
}
if {!$linked} {
  puts "FRC_LINK_FAILED $top"
  exit 1
}
read_sdc $sdc_file
set clocks {}
foreach clock [get_clocks *] {
  lappend clocks [get_name $clock]
}

# Reset trees are not buffered before placement, so recovery and removal
# checks are left out and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Worst path per clock and corner
# ----------------------------------------------------------------------------
proc frc_pin_name {pin} {
  if {$pin eq "NULL" || $pin eq ""} {
    return "-"
  }
  return [get_full_name $pin]
}

foreach {corner check} {WC max BC min} {
  foreach clock $clocks {
    set paths [find_timing_paths -path_delay $check -corner $corner \
                   -to [get_clocks $clock] -group_path_count 1 \
                   -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      puts "FRC_PATH corner=$corner check=$check clock=$clock slack=none"
      continue
    }
    # Crossings form a path group of their own, so the worst of the groups
    # is taken.
    set path [lindex $paths 0]
    foreach candidate $paths {
      if {[get_property $candidate slack] < [get_property $path slack]} {
        set path $candidate
      }
    }
    set slack [get_property $path slack]
    set start [frc_pin_name [get_property $path startpoint]]
    set end [frc_pin_name [get_property $path endpoint]]
    puts [format "FRC_PATH corner=%s check=%s clock=%s slack=%.1f start=%s end=%s" \
              $corner $check $clock $slack $start $end]
    if {$check eq "max"} {
      report_checks -path_delay max -corner $corner -to [get_clocks $clock] \
          -group_path_count 1 -format full -digits 1 -fields {fanout}
    }
  }
}

# ----------------------------------------------------------------------------
# Worst endpoints of the core clock
# ----------------------------------------------------------------------------
foreach path [find_timing_paths -path_delay max -corner WC -to [get_clocks clk_core] \
                  -group_path_count 20 -endpoint_path_count 1] {
  puts [format "FRC_WORST slack=%.1f start=%s end=%s" [get_property $path slack] \
            [frc_pin_name [get_property $path startpoint]] \
            [frc_pin_name [get_property $path endpoint]]]
}

# ----------------------------------------------------------------------------
# Failing endpoints
# ----------------------------------------------------------------------------
foreach {corner check} {WC max BC min} {
  foreach clock $clocks {
    set paths [find_timing_paths -path_delay $check -corner $corner \
                   -to [get_clocks $clock] -group_path_count 1000000 \
                   -endpoint_path_count 1 -slack_max 0]
    puts [format "FRC_FAILING clock=%s check=%s endpoints=%d" $clock $check [llength $paths]]
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
set clock_ports {}
foreach clock [get_clocks *] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set missing 0
set input_count 0
set output_count 0
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_ports $name] >= 0} {
    continue
  }
  if {[get_property $port direction] eq "input"} {
    incr input_count
  } else {
    incr output_count
  }
  if {![info exists ::frc_port_clocks] || ![dict exists $::frc_port_clocks $name] ||
      [llength [dict get $::frc_port_clocks $name]] != 1} {
    puts "FRC_PORT_MISSING $name"
    incr missing
  }
}
puts "FRC_PORTS inputs=$input_count outputs=$output_count missing=$missing"

# ----------------------------------------------------------------------------
# Constraint coverage
# ----------------------------------------------------------------------------
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops
puts "FRC_STA_DONE"
