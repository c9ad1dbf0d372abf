# ============================================================================
# capture_macros.tcl : macro placement of the capture unit
# ============================================================================

# The macros have all their pins on one long side. They are placed in two
# rows along the bottom and top of the die, in pairs whose pin sides face a
# channel, and the logic sits in the channels and in the band between the
# rows. The two macros of a pair hold the same bits of the two band halves or
# of the two signature banks, so they share their write data and read
# multiplexer in the channel. Clock and address pins face the middle band,
# where the clock trees start.

# ----------------------------------------------------------------------------
# Dimensions (um)
# ----------------------------------------------------------------------------
set margin_x   5.0
set margin_y   3.0
set channel    12.0
set back_gap   2.4
set mid_band   56.0
set ram_width  20.33
set ram_height 166.6
set reg_height 33.6

set pair_pitch [expr {2 * $ram_width + $channel + $back_gap}]
set bottom_y   $margin_y
set top_y      [expr {$margin_y + $ram_height + $mid_band}]

# ----------------------------------------------------------------------------
# Macros by function
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set macros [dict create]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set macros [$inst getName] $inst
  }
}

proc capture_macro {pattern} {
  set found {}
  foreach name [dict keys $::macros] {
    if {[regexp -- $pattern [string map {\\ {}} $name]]} {
      lappend found $name
    }
  }
  if {[llength $found] != 1} {
    error "capture_macros.tcl: [llength $found] macros match $pattern"
  }
  return [lindex $found 0]
}

set placed {}
proc capture_place {name x y orient} {
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  lappend ::placed $name
}

# Pin side left in R0 and MX, right in MY and R180. Clock at the top in R0
# and MY, at the bottom in MX and R180.
proc capture_pair {left right slot row} {
  set x [expr {$::margin_x + $slot * $::pair_pitch}]
  set right_x [expr {$x + $::ram_width + $::channel}]
  if {$row eq "bottom"} {
    capture_place $left $x $::bottom_y MY
    capture_place $right $right_x $::bottom_y R0
  } else {
    capture_place $left $x $::top_y R180
    capture_place $right $right_x $::top_y MX
  }
}

set band_ram {^u_band\.gen_half\[%d\]\.u_ram\..*\.gen_col\[%d\]\.}
set sig_ram  {^u_signature\.gen_bank\[%d\]\.u_bank\..*\.gen_row\[%d\]\.gen_col\[%d\]\.}
set line_ram {^u_quarter\.u_line_ram\..*\.gen_col\[%d\]\.}

# ----------------------------------------------------------------------------
# Bottom row: band columns 0 to 7
# ----------------------------------------------------------------------------
for {set col 0} {$col < 8} {incr col} {
  capture_pair [capture_macro [format $band_ram 0 $col]] \
    [capture_macro [format $band_ram 1 $col]] $col bottom
}

# ----------------------------------------------------------------------------
# Top row: band column 8, signature, quarter
# ----------------------------------------------------------------------------
# Band column 8 holds only the last bits of a word.
capture_pair [capture_macro [format $band_ram 0 8]] \
  [capture_macro [format $band_ram 1 8]] 0 top

set slot 1
foreach sig_row {0 1} {
  foreach sig_col {0 1 2} {
    capture_pair [capture_macro [format $sig_ram 0 $sig_row $sig_col]] \
      [capture_macro [format $sig_ram 1 $sig_row $sig_col]] $slot top
    incr slot
  }
}

# The pair sum RAM and a column of the four line register files face one
# channel.
set pair_x [expr {$margin_x + $slot * $pair_pitch}]
capture_place [capture_macro {^u_quarter\.u_pair_ram\.}] $pair_x $top_y R180

set line_x [expr {$pair_x + $ram_width + $channel}]
for {set col 0} {$col < 4} {incr col} {
  set line_y [expr {$top_y + $col * ($reg_height + $back_gap)}]
  capture_place [capture_macro [format $line_ram $col]] $line_x $line_y MX
}

# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
foreach name [dict keys $macros] {
  if {[lsearch -exact $placed $name] < 0} {
    error "capture_macros.tcl: $name has no place"
  }
}
foreach name $placed {
  [dict get $macros $name] setPlacementStatus FIRM
}
