// L2 slice testbench for the host-coherent path, reduced slice of 64 sets
// build-cost: 220
// cxx-opt-tb: -O0
-f rtl/pbl_rtl.f
--timescale 1ns/1ps
-GSLICE_SETS=64
dv/l2i/tb.vlt
dv/l2i/build.vlt
dv/l2/pbl_l2_ecc_tb_pkg.sv
dv/l2/pbl_l2_tag_inject.sv
dv/l2/pbl_l2_axi_mem.sv
dv/l2/pbl_l2_mshr_order_check.sv
dv/l2i/pbl_l2i_ace_slave.sv
dv/l2i/tb.sv
--top-module tb
dv/coverage/pbl_l2_back_cover.sv
dv/coverage/pbl_l2_atomic_cover.sv
dv/coverage/pbl_l2_slice_cover.sv
dv/coverage/pbl_l2_sys_cover.sv
