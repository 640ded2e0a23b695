`verilator_config
// Testbench models update their own state at once inside a clock edge
lint_off -rule BLKSEQ -file "*dv/reconfig/*"
// Counters and indices in the testbench are plain integers
lint_off -rule WIDTHEXPAND -file "*dv/reconfig/*"
lint_off -rule WIDTHTRUNC -file "*dv/reconfig/*"
// Records are passed whole and read in part
lint_off -rule UNUSEDSIGNAL -file "*dv/reconfig/*"
lint_off -rule UNUSEDPARAM -file "*dv/reconfig/*"
