# =============================================================================
# constraint.sdc
# Core clock and port budgets for unit layout
# =============================================================================

set clock_period 1876
set io_budget    [expr {0.3 * $clock_period}]

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Port delays count from the clock pin of one flip-flop of the unit, so after
# clock tree synthesis they carry its insertion delay at each corner, as the
# registers of the neighbouring units on the same tree would. Counted from the
# ideal clock edge, every input-to-register hold check took the whole insertion
# delay (up to 254 ps), more than hold buffering could repair.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
if {$reference eq ""} {
  error "constraint.sdc: no flip-flop to time the ports from"
}

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_budget -clock core_clk -reference_pin $reference $data_inputs
set_input_delay  -min 0          -clock core_clk -reference_pin $reference $data_inputs
set_output_delay -max $io_budget -clock core_clk -reference_pin $reference [all_outputs]
set_output_delay -min 0          -clock core_clk -reference_pin $reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The slice number is tied to a constant at each slice instance and never
# changes while the clock runs, so no path from it is timed
set strap [get_ports -quiet i_slice_id*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}
