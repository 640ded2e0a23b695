`verilator_config
// Testbench models update their own state at once inside a clock edge
lint_off -rule BLKSEQ -file "*dv/sysd/*"
// Counters, addresses and lane indices in the testbench are plain integers
lint_off -rule WIDTHEXPAND -file "*dv/sysd/*"
lint_off -rule WIDTHTRUNC -file "*dv/sysd/*"
// Flits are passed whole and read in part
lint_off -rule UNUSEDSIGNAL -file "*dv/sysd/*"
