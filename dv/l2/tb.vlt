`verilator_config
// Testbench arithmetic mixes int, longint and package constants on purpose
lint_off -rule WIDTHEXPAND -file "*dv/l2/*"
lint_off -rule WIDTHTRUNC -file "*dv/l2/*"
