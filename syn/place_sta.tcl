# =============================================================================
# place_sta.tcl
# Slow-corner timing of a placed unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PBL_PLACE_ODB) 2_floorplan.sdc

estimate_parasitics -placement

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# Setup is worst at the slow corner (WC), so the max reports over both corners
# are the slow-corner figures.
puts "design $::env(DESIGN_NICKNAME) from $::env(PBL_PLACE_ODB)"
puts "instances [sta::network_leaf_instance_count]"
report_wns -max -digits 1
report_tns -max -digits 1
report_wns -min -digits 1
report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout slew capacitance} -digits 1
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1]
puts "failing endpoints [llength $failing]"
