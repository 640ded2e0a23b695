# =============================================================================
# gate.tcl
# Reduced unit netlist for gate-level simulation
# =============================================================================

# ABC merges the cell libraries in the order given, and with the directory
# order of glob (INVBUF first) the merged library lost the INVBUF cells and the
# mapped units did not match their RTL in simulation. The libraries go in
# sorted order, which mapped correctly.
rename glob glob_unsorted
proc glob {args} {
  return [lsort [glob_unsorted {*}$args]]
}

source syn/synth.tcl

# -----------------------------------------------------------------------------
# Parameters
# -----------------------------------------------------------------------------
# The RTL around the unit still passes its parameters, so the netlist declares
# them with the values it was built for and stops a simulation that asks for
# others.
set netlist $out_dir/$top.v
set handle [open $netlist r]
set text [read $handle]
close $handle

set declarations {}
set mismatch {}
foreach pair $::env(GATE_PARAMS) {
  lassign [split $pair =] name value
  lappend declarations "parameter $name = $value"
  lappend mismatch "($name != $value)"
}

if {[llength $declarations] > 0} {
  set header "module $top #([join $declarations {, }]) ("
  set check "  initial if ([join $mismatch { || }])\n    \$fatal(1, \"$top: netlist built for [join $::env(GATE_PARAMS) { }]\");\n"
  if {[regsub "module $top\\(" $text $header text] != 1} {
    error "no module header for $top in $netlist"
  }
  if {[regsub {\nendmodule\s*$} $text "\n$check\nendmodule\n" text] != 1} {
    error "no endmodule in $netlist"
  }
}

set handle [open $netlist w]
puts -nonewline $handle $text
close $handle
