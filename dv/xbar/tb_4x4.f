// Verilator arguments for the crossbar testbench, 4 SMs, 4 slices, no host port
// build-cost: 50
// cxx-opt: -O0
rtl/common/pbl_pkg.sv
dv/xbar/waivers.vlt
-y rtl/common
-y rtl/xbar
+libext+.sv
dv/xbar/tb.sv
dv/xbar/pbl_xbar_out_check.sv
--top-module tb
-GNUM_SM=4
-GNUM_SLICE=4
-GHOST_PORT=0
