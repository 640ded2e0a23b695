// Verilator arguments for the crossbar testbench, 16 SMs, 16 slices, host port
// build-cost: 330
rtl/common/pbl_pkg.sv
dv/xbar/waivers.vlt
-y rtl/common
-y rtl/xbar
+libext+.sv
dv/xbar/tb.sv
dv/xbar/pbl_xbar_out_check.sv
--top-module tb
-GNUM_SM=16
-GNUM_SLICE=16
-GHOST_PORT=1
