`verilator_config
// Testbench arithmetic mixes int, longint and package constants on purpose
lint_off -rule WIDTHEXPAND -file "*dv/l2i/*"
lint_off -rule WIDTHTRUNC -file "*dv/l2i/*"
// Model state in testbench processes is updated with blocking assignments
lint_off -rule BLKSEQ -file "*dv/l2i/*"
// The testbench does not read every constant output
lint_off -rule UNUSEDSIGNAL -file "*dv/l2i/*"
// The testbench clock starts from a declared value
lint_off -rule PROCASSINIT -file "*dv/l2i/*"
// The memory model of the slice testbench is shared and kept as it is
lint_off -rule WIDTHEXPAND -file "*dv/l2/pbl_l2_axi_mem.sv"
lint_off -rule WIDTHTRUNC -file "*dv/l2/pbl_l2_axi_mem.sv"
lint_off -rule BLKSEQ -file "*dv/l2/pbl_l2_axi_mem.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/l2/pbl_l2_axi_mem.sv"
// The tag-RAM fault injector of the slice testbench is shared as it is
lint_off -rule WIDTHEXPAND -file "*dv/l2/pbl_l2_tag_inject.sv"
lint_off -rule WIDTHTRUNC -file "*dv/l2/pbl_l2_tag_inject.sv"
lint_off -rule BLKSEQ -file "*dv/l2/pbl_l2_tag_inject.sv"
