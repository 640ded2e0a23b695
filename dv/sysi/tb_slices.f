// Two variant I slices of 64 sets sharing the system port
// build-cost: 320
// cxx-opt: -O0
-f rtl/pbl_rtl.f
--timescale 1ns/1ps
-GSLICE_SETS=64
dv/sysi/tb.vlt
dv/l2i/tb.vlt
dv/l2/pbl_l2_axi_mem.sv
dv/l2i/pbl_l2i_ace_slave.sv
dv/sysi/pbl_sysi_host.sv
dv/sysi/tb_slices.sv
--top-module tb_slices
