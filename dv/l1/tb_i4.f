// Verilator arguments for the L1 testbench, variant I with 4 slices
// build-cost: 160
// cxx-opt-tb: -O0
rtl/common/pbl_pkg.sv
rtl/l1/pbl_l1_pkg.sv
dv/l1/waivers.vlt
-y rtl/common
-y rtl/l1
+libext+.sv
dv/l1/pbl_l1_ref_pkg.sv
dv/l1/pbl_l1_xbar_bfm.sv
dv/l1/tb.sv
--top-module tb
-GBUILD_I=1
-GNUM_SLICE=4
dv/coverage/pbl_l1_cover.sv
