`verilator_config
// Testbench models update their own state at once inside a clock edge
lint_off -rule BLKSEQ -file "*dv/l1/*"
// Address arithmetic in the testbench is done in 64 bits on purpose
lint_off -rule WIDTHEXPAND -file "*dv/l1/*"
// Request records and packed structures are passed whole and read in part
lint_off -rule UNUSEDSIGNAL -file "*dv/l1/*"
// The reference package also holds its classes
lint_off -rule DECLFILENAME -file "*dv/l1/pbl_l1_ref_pkg.sv"
