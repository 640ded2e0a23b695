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
