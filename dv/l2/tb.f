// L2 slice testbench, reduced slice of 64 sets
// build-cost: 180
// cxx-opt-tb: -O0
-f rtl/pbl_rtl.f
--timescale 1ns/1ps
-GSLICE_SETS=64
// Gate optimization is off: it took about 60 of the 80 CPU seconds of
// verilating this bench, which every slice mutant repeats, and the tests run
// no slower with the same coverage points
-fno-gate
dv/l2/tb.vlt
dv/l2/pbl_l2_ecc_tb_pkg.sv
dv/l2/pbl_l2_ecc_inject.sv
dv/l2/pbl_l2_tag_inject.sv
dv/l2/pbl_l2_axi_mem.sv
dv/l2/pbl_l2_mshr_order_check.sv
dv/l2/tb.sv
--top-module tb
dv/coverage/pbl_l2_back_cover.sv
dv/coverage/pbl_l2_atomic_cover.sv
dv/coverage/pbl_l2_slice_cover.sv
