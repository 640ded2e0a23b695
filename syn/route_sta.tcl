# =============================================================================
# route_sta.tcl
# Routed timing of a finished unit at every corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

proc report_line { text } {
  puts $text
  puts $::report $text
}

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Fill and tap cells are left out of the cell count and the utilization.
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    incr macros
  } elseif { $type in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    continue
  } else {
    incr cells
  }
  set cell_area [expr { $cell_area + [$master getWidth] * [$master getHeight] }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] }]

report_line "design $::env(DESIGN_NICKNAME)"
report_line "cells $cells"
report_line "macros $macros"
report_line [format "utilization %.1f" [expr { 100.0 * $cell_area / $core_area }]]
report_line "routed [design_is_routed]"

# -----------------------------------------------------------------------------
# Setup and hold at each corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr { 1e12 * [sta::worst_slack_scene $scene $min_max] }]
    set tns [expr { 1e12 * [sta::total_negative_slack_scene_cmd $scene $min_max] }]
    # A path search frees the paths of the one before, so the worst path is
    # named before the failing endpoints are counted.
    set path [lindex [find_timing_paths -scenes $corner -path_delay $min_max] 0]
    set from [get_full_name [get_property $path startpoint]]
    set to [get_full_name [get_property $path endpoint]]
    set failing [find_timing_paths -scenes $corner -path_delay $min_max -slack_max 0 \
      -group_path_count 100000 -endpoint_path_count 1]
    report_line [format "corner %s %s worst %.1f tns %.1f failing %d from %s to %s" \
      $corner $check $worst $tns [llength $failing] $from $to]
  }
}

close $report
