# ============================================================================
# frc.sdc : clocks and port delays of Bingol-FRC
# ============================================================================

# Units are those of the ASAP7 libraries (ps, fF). The same file constrains
# the top level and a single unit, whose core clock port is clk_i. Capture
# and output timing as units also carry clk_in_i or clk_out_i.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
set frc_build tv
if {[info exists ::env(FRC_BUILD)]} {
  set frc_build $::env(FRC_BUILD)
}

set core_period 2500.0
set out_period  3367.0
if {$frc_build eq "gaming"} {
  set in_period 3367.0
} else {
  set in_period 6734.0
}

set frc_is_top [expr {[llength [get_ports -quiet clk_core_i]] > 0}]

if {$frc_is_top} {
  create_clock -name clk_core -period $core_period [get_ports clk_core_i]
  create_clock -name clk_in   -period $in_period   [get_ports clk_in_i]
  create_clock -name clk_out  -period $out_period  [get_ports clk_out_i]
} else {
  create_clock -name clk_core -period $core_period [get_ports clk_i]
  if {[llength [get_ports -quiet clk_in_i]] > 0} {
    create_clock -name clk_in -period $in_period [get_ports clk_in_i]
  }
  if {[llength [get_ports -quiet clk_out_i]] > 0} {
    create_clock -name clk_out -period $out_period [get_ports clk_out_i]
  }
}

set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold  10 [all_clocks]

# ----------------------------------------------------------------------------
# Crossings
# ----------------------------------------------------------------------------
# Every crossing between the three clocks goes through frc_sync_2ff,
# frc_pulse_sync, frc_reqack_sync or the Gray-coded frc_async_fifo. Their
# paths stay timed, without the clocks' unrelated latencies, so that the
# bits of a Gray pointer or a held request bundle arrive within one cycle of
# the faster clock. The hold bound of zero keeps the hold check on the data
# path alone.
foreach launch [get_clocks *] {
  foreach capture [get_clocks *] {
    if {[get_name $launch] eq [get_name $capture]} {
      continue
    }
    set crossing_limit [expr {min([get_property $launch period], [get_property $capture period])}]
    set_max_delay -ignore_clock_latency $crossing_limit -from $launch -to $capture
    set_min_delay -ignore_clock_latency 0.0 -from $launch -to $capture
  }
}

# ----------------------------------------------------------------------------
# Port environment
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Maximum delays leave 60 % of the cycle inside the block on every port. An
# input changes no earlier than 5 % of the cycle after the edge, and every
# output is held for that long, so the hold budgets of two units that are
# timed apart meet at their boundary.
#
# A unit's port delays are measured from the clock at one of its own flops
# rather than at its clock port. After the clock tree is built, the unit's
# ports then see the same edge as its flops, which is what they see in a
# chip whose tree brings every unit's sinks to one insertion delay. Measured
# from the clock port, a unit's own insertion would be taken from its
# outputs' setup budget and added to its inputs' hold requirement.
#
# Each port is recorded with its clock, so the timing run can show that
# every port got both delays on exactly one clock.
set ::frc_port_clocks [dict create]

proc frc_reference_pin {clock} {
  set flops {}
  foreach pin [all_registers -clock $clock -clock_pins -edge_triggered] {
    set cell [get_cells -of_objects $pin]
    if {![string match fakeram* [get_property $cell ref_name]]} {
      lappend flops [get_full_name $pin]
    }
  }
  if {[llength $flops] == 0} {
    error "frc.sdc: no flop on clock [get_name $clock] for its port delays"
  }
  return [get_pins [lindex [lsort $flops] 0]]
}

proc frc_port_delays {clock period inputs outputs {reference {}}} {
  set anchor {}
  if {$reference ne ""} {
    set anchor [list -reference_pin $reference]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max [expr {0.40 * $period}] -clock $clock {*}$anchor $inputs
    set_input_delay -min [expr {0.05 * $period}] -clock $clock {*}$anchor $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {0.40 * $period}] -clock $clock {*}$anchor $outputs
    set_output_delay -min [expr {-0.05 * $period}] -clock $clock {*}$anchor $outputs
  }
  foreach port [concat $inputs $outputs] {
    dict lappend ::frc_port_clocks [get_full_name $port] $clock
  }
}

if {$frc_is_top} {
  frc_port_delays clk_in $in_period \
      [get_ports {s_axis_t*_i rst_in_ni}] \
      [get_ports {s_axis_tready_o}]

  frc_port_delays clk_out $out_period \
      [get_ports {rst_out_ni}] \
      [get_ports {vid_*}]

  frc_port_delays clk_core $core_period \
      [get_ports {m_axi_*_i p*_i rst_core_ni}] \
      [get_ports {m_axi_*_o prdata_o pready_o pslverr_o irq_o}]
} else {
  # A unit's own pixel-clock ports are timed on that clock.
  set in_ports     [get_ports -quiet {s_t*_i rst_in_ni}]
  set in_outputs   [get_ports -quiet {s_tready_o}]
  set out_ports    [get_ports -quiet {rst_out_ni}]
  set out_outputs  [get_ports -quiet {vid_*}]
  set pixel_names  {}
  foreach port [concat $in_ports $in_outputs $out_ports $out_outputs] {
    lappend pixel_names [get_name $port]
  }
  set core_inputs  {}
  set core_outputs {}
  foreach port [all_inputs -no_clocks] {
    if {[lsearch -exact $pixel_names [get_name $port]] < 0} {
      lappend core_inputs $port
    }
  }
  foreach port [all_outputs] {
    if {[lsearch -exact $pixel_names [get_name $port]] < 0} {
      lappend core_outputs $port
    }
  }
  foreach {name period inputs outputs} [list \
      clk_in   $in_period   $in_ports    $in_outputs \
      clk_out  $out_period  $out_ports   $out_outputs \
      clk_core $core_period $core_inputs $core_outputs] {
    set clock [get_clocks -quiet $name]
    if {[llength $clock] > 0} {
      frc_port_delays $name $period $inputs $outputs [frc_reference_pin $clock]
    }
  }
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The reset inputs of the top level only reach the asynchronous pins of
# frc_reset_sync, whose release is synchronous to its own clock. A unit's
# reset port stands for the output of such a synchronizer and is timed.
if {$frc_is_top} {
  set_false_path -from [get_ports {rst_in_ni rst_core_ni rst_out_ni}]
}
