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
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $io_budget -clock core_clk $data_inputs
set_input_delay  -min 0          -clock core_clk $data_inputs
set_output_delay -max $io_budget -clock core_clk [all_outputs]
set_output_delay -min 0          -clock core_clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]
