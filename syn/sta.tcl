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

# FRC_LAYOUTS lists MODULE=FOLDER pairs of laid-out units, whose final
# netlist in FOLDER is read after the stitched one and so takes the place
# of the synthesized module.
set layouts [dict create]
if {[info exists ::env(FRC_LAYOUTS)]} {
  foreach entry $::env(FRC_LAYOUTS) {
    lassign [split $entry =] module folder
    dict set layouts $module $folder
    read_verilog $folder/6_final.v
  }
}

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

# ----------------------------------------------------------------------------
# Laid-out units
# ----------------------------------------------------------------------------
# Each instance of a laid-out unit takes the wires extracted from its layout,
# and its clock propagates through its own tree from the cells on its clock
# ports. The other clocks stay ideal, so every unit's clock port sees the
# same edge.
set layout_instances {}
dict for {module folder} $layouts {
  set instances [get_cells -quiet -hierarchical -filter "ref_name == $module"]
  if {[llength $instances] == 0} {
    puts "FRC_LAYOUT_MISSING $module"
    exit 1
  }
  foreach instance $instances {
    set name [get_full_name $instance]
    read_spef -path $name $folder/6_final.spef
    set roots {}
    foreach pin [get_pins -quiet $name/clk*_i] {
      foreach load [get_pins -quiet -of_objects [get_nets $name/[get_name $pin]]] {
        if {![get_property [get_cells -of_objects $load] is_hierarchical]} {
          lappend roots $load
        }
      }
    }
    if {[llength $roots] == 0} {
      puts "FRC_LAYOUT_MISSING $module clock tree"
      exit 1
    }
    set_propagated_clock $roots
    puts "FRC_LAYOUT module=$module instance=$name roots=[llength $roots]"
    lappend layout_instances $instance
  }
}
if {[llength $layout_instances] > 0} {
  report_parasitic_annotation
}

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
# Hold at unit edges
# ----------------------------------------------------------------------------
# The hold of these paths rests on the port budgets of the unit SDC: from
# the input ports, to the output ports, and in the chip from one unit into
# another. Each is searched over all clocks and split by capture clock, and
# the failing endpoints are counted only when the worst path fails.
proc frc_edge_hold {edge clocks args} {
  set worst [dict create]
  set failing [dict create]
  if {[lsearch -exact $args {}] < 0} {
    # A search frees the paths of the one before, so only their figures are kept.
    foreach path [find_timing_paths -path_delay min -corner BC {*}$args \
                      -group_path_count 1 -endpoint_path_count 1] {
      set clock [get_name [get_property $path endpoint_clock]]
      set slack [get_property $path slack]
      if {![dict exists $worst $clock] || $slack < [lindex [dict get $worst $clock] 0]} {
        dict set worst $clock [list $slack [frc_pin_name [get_property $path startpoint]] \
                                   [frc_pin_name [get_property $path endpoint]]]
      }
    }
    set fails 0
    dict for {clock figures} $worst {
      set fails [expr {$fails || [lindex $figures 0] < 0}]
    }
    if {$fails} {
      foreach path [find_timing_paths -path_delay min -corner BC {*}$args \
                        -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
        set clock [get_name [get_property $path endpoint_clock]]
        dict set failing $clock [frc_pin_name [get_property $path endpoint]] 1
      }
    }
  }
  foreach clock $clocks {
    if {![dict exists $worst $clock]} {
      puts "FRC_EDGE edge=$edge clock=$clock slack=none"
      continue
    }
    lassign [dict get $worst $clock] slack start end
    set count 0
    if {[dict exists $failing $clock]} {
      set count [dict size [dict get $failing $clock]]
    }
    puts [format "FRC_EDGE edge=%s clock=%s slack=%.1f failing=%d start=%s end=%s" \
              $edge $clock $slack $count $start $end]
  }
}

frc_edge_hold inputs $clocks -from [all_inputs -no_clocks]
frc_edge_hold outputs $clocks -to [all_outputs]

# A unit input wired straight to a chip input is left to the port figures.
# The unit output pins cannot be a second -through, because an output and
# the input it drives sit on one net and the search matches only the first.
if {$top eq "frc_top"} {
  set unit_inputs {}
  foreach cell [get_cells *] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      set net [get_nets -quiet -of_objects $pin]
      if {[get_property $pin direction] ne "input" || $net eq ""} {
        continue
      }
      set from_port 0
      foreach port [get_ports -quiet -of_objects $net] {
        if {[get_property $port direction] eq "input"} {
          set from_port 1
        }
      }
      if {!$from_port} {
        lappend unit_inputs $pin
      }
    }
  }
  frc_edge_hold units $clocks -through $unit_inputs
}

# Paths into and out of each laid-out unit
foreach instance $layout_instances {
  set name [get_full_name $instance]
  set inputs {}
  set outputs {}
  foreach pin [get_pins -of_objects $instance] {
    if {[get_property $pin direction] eq "output"} {
      lappend outputs $pin
    } elseif {![string match clk*_i [get_name $pin]]} {
      lappend inputs $pin
    }
  }
  frc_edge_hold into:$name $clocks -through $inputs
  frc_edge_hold from:$name $clocks -through $outputs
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
