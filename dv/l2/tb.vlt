`verilator_config
// Testbench arithmetic mixes int, longint and package constants on purpose
lint_off -rule WIDTHEXPAND -file "*dv/l2/*"
lint_off -rule WIDTHTRUNC -file "*dv/l2/*"
// Model state in testbench processes is updated with blocking assignments, the slice inputs non-blocking
lint_off -rule BLKSEQ -file "*dv/l2/*"
// The testbench observes only the status outputs that its tests check
lint_off -rule UNUSEDSIGNAL -file "*dv/l2/*"
// The testbench clock starts from a declared value
lint_off -rule PROCASSINIT -file "*dv/l2/*"
// Coverage is counted on the RTL and the cover modules only
coverage_off -file "*dv/l2/*"
// Module tb keeps its own class, so that its test sequences compile at -O0
// (cxx-opt-tb in tb.f), while the slice and the models compile at -O1
no_inline -module "tb"
no_inline -module "pbl_l2_slice"
no_inline -module "pbl_l2_axi_mem"
