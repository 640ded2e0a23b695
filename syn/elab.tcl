# =============================================================================
# elab.tcl
# Structural checks after elaboration in Yosys
# =============================================================================

# read_slang has already lowered every process and flattened the design, so
# proc and opt_clean are not run. Logic that drives nothing stays in and is
# checked with the rest.
yosys select -assert-none p:*
yosys hierarchy -check
yosys flatten

# Undriven, multiply driven and combinational loops
yosys check -assert

# No latch of any kind
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH_*
yosys stat
