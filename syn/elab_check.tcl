# ============================================================================
# elab_check.tcl : structural checks after elaboration
# ============================================================================
yosys hierarchy -check -top frc_top
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys stat
