# =============================================================================
# cts_repair.tcl
# Timing repair after clock tree synthesis with a higher hold buffer limit
# =============================================================================

# Runs in place of the flow's own repair (SKIP_CTS_REPAIR_TIMING), with the
# same margins and the detailed placement that follows it.

# Hold first with the platform's hold buffers, where the unit asks for them
set hold_cells $::env(PBL_HOLD_CELLS)
if { [llength $hold_cells] > 0 } {
  unset_dont_use [get_lib_cells $hold_cells]
  repair_timing_helper -hold -max_buffer_percent $::env(PBL_HOLD_BUFFER_PERCENT)
  set_dont_use [get_lib_cells $hold_cells]
  set hold_count 0
  foreach inst [get_cells -hierarchical *] {
    if { [lsearch -exact $hold_cells [get_property $inst ref_name]] >= 0 } {
      incr hold_count
    }
  }
  puts "Hold cells placed: $hold_count"
}

repair_timing_helper -max_buffer_percent $::env(PBL_HOLD_BUFFER_PERCENT)

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
