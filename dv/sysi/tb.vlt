`verilator_config
// Testbench arithmetic mixes int, longint and package constants on purpose
lint_off -rule WIDTHEXPAND -file "*dv/sysi/*"
lint_off -rule WIDTHTRUNC -file "*dv/sysi/*"
// Model state in testbench processes is updated with blocking assignments
lint_off -rule BLKSEQ -file "*dv/sysi/*"
// The testbench does not read every constant output
lint_off -rule UNUSEDSIGNAL -file "*dv/sysi/*"
// The testbench clock starts from a declared value
lint_off -rule PROCASSINIT -file "*dv/sysi/*"
