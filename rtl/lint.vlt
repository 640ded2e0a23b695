`verilator_config
// =============================================================================
// lint.vlt
// Lint waivers, each with its reason
// =============================================================================

// The package holds constants shared by all units, and every unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/pbl_pkg.sv"
// The variant I builds compile the host port package without using it
lint_off -rule UNUSEDPARAM -file "*rtl/sys/pbl_sys_d_pkg.sv"
// The sequencer and the register block share this package, and each uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/top/pbl_reconfig_pkg.sv"

// Outputs that nothing reads yet are connected by name with an empty reference
lint_off -rule PINCONNECTEMPTY

// The host port counts W beats from AWLEN and ignores WLAST, and it has no
// use for the lock, cache and protection attributes
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_wlast*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_awlock*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_arlock*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_awcache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_arcache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/pbl_top_d.sv" -match "*i_host_arprot*"
