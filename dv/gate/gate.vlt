// =============================================================================
// gate.vlt
// Lint and inlining for the unit netlists
// =============================================================================

`verilator_config

// Netlists and cell models are generated, so their lint is not read
lint_off -file "*build/gate/*"

// Every L1 and every slice share one netlist, which is compiled once
no_inline -module "pbl_l1"
no_inline -module "pbl_l2_slice"
