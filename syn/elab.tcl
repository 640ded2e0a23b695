# =============================================================================
# elab.tcl
# Structural checks after elaboration in Yosys
# =============================================================================

yosys hierarchy -check
yosys proc
yosys opt_clean
yosys flatten
yosys opt_clean

# Undriven, multiply driven and combinational loops
yosys check -assert

# No latch of any kind
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_*
yosys stat
