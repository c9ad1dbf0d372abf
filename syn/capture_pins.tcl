# ============================================================================
# capture_pins.tcl : clock pins of the capture unit
# ============================================================================

# Both clock pins are placed at the middle band between the macro rows, where
# the roots of their trees are, so that the clock reaches the tree without a
# long wire around the macros.
set_io_pin_constraint -pin_names {clk_i}    -region left:192-203
set_io_pin_constraint -pin_names {clk_in_i} -region right:192-203
