# =============================================================================
# sta.tcl
# Slow-corner timing of one synthesized unit
# =============================================================================

set top     $::env(SYN_TOP)
set out_dir $::env(SYN_OUT)
set lib_dir $::env(SYN_LIB_DIR)
set period  $::env(SYN_PERIOD)
set nldm    $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# -----------------------------------------------------------------------------
# Libraries and netlist
# -----------------------------------------------------------------------------
foreach lib [concat [glob $lib_dir/asap7sc7p5t_*.lib] \
               [list $nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib] \
               [glob $nldm/fakeram7_*.lib] [glob $nldm/fakeregfile_*.lib]] {
  read_liberty $lib
}
read_verilog $out_dir/$top.v
link_design $top

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------
set io_budget   [expr {0.3 * $period}]
set data_inputs {}
foreach port [all_inputs] {
  if {![regexp {^i_(clk|rst_n)$} [get_full_name $port]]} {
    lappend data_inputs $port
  }
}

create_clock -name core_clk -period $period [get_ports i_clk]

set_input_delay  -max $io_budget -clock core_clk $data_inputs
set_input_delay  -min 0          -clock core_clk $data_inputs
set_output_delay -max $io_budget -clock core_clk [all_outputs]
set_output_delay -min 0          -clock core_clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# The reset tree is built in layout, so its unbuffered fan-out is left out here.
set_input_delay  0 -clock core_clk [get_ports i_rst_n]
set_false_path -from [get_ports i_rst_n]

# The slice number is tied to a constant at each slice instance and never
# changes while the clock runs, so no path from it is timed
set strap [get_ports -quiet i_slice_id*]
if {[llength $strap] > 0} {
  set_false_path -from $strap
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_units
report_wns
report_tns
report_worst_slack -max
report_worst_slack -min
puts "failing endpoints: [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 -endpoint_path_count 1]]"
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout slew cap} -digits 1
report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -digits 1
