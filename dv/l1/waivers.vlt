`verilator_config
// Testbench models update their own state at once inside a clock edge
lint_off -rule BLKSEQ -file "*dv/l1/*"
// Address arithmetic in the testbench is done in 64 bits on purpose
lint_off -rule WIDTHEXPAND -file "*dv/l1/*"
// Request records and packed structures are passed whole and read in part
lint_off -rule UNUSEDSIGNAL -file "*dv/l1/*"
// The reference package also holds its classes
lint_off -rule DECLFILENAME -file "*dv/l1/pbl_l1_ref_pkg.sv"
// Coverage is counted on the RTL and the cover modules only
coverage_off -file "*dv/l1/*"
// Module tb keeps its own class, so that its test sequences compile at -O0
// (cxx-opt-tb in tb.f), while the L1 and the crossbar model compile at -O1
no_inline -module "tb"
no_inline -module "pbl_l1"
no_inline -module "pbl_l1_xbar_bfm"
