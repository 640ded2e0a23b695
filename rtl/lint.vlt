`verilator_config
// =============================================================================
// lint.vlt
// Lint waivers, each with its reason
// =============================================================================

// The package holds constants shared by all units, and every unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/pbl_pkg.sv"
// The sequencer and the register block share this package, and each uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/top/pbl_reconfig_pkg.sv"

// Outputs that nothing reads yet are connected by name with an empty reference
lint_off -rule PINCONNECTEMPTY


// The D system-port bridge is not built, so its top-level inputs are unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_*"
