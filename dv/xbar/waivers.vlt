`verilator_config
// Testbench models update their own state at once inside a clock edge
lint_off -rule BLKSEQ -file "*dv/xbar/*"
// Counters and sequence numbers in the testbench are plain integers
lint_off -rule WIDTHEXPAND -file "*dv/xbar/*"
lint_off -rule WIDTHTRUNC -file "*dv/xbar/*"
// Flits are passed whole and read in part
lint_off -rule UNUSEDSIGNAL -file "*dv/xbar/*"
