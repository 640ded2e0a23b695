// Sequencer testbench, variant D, 16 SMs, 16 slices
// build-cost: 150
// cxx-opt: -O0
-f rtl/pbl_rtl.f
dv/reconfig/waivers.vlt
dv/common/pbl_tb_pkg.sv
dv/reconfig/pbl_rc_tb_pkg.sv
dv/reconfig/pbl_rc_env.sv
dv/reconfig/tb.sv
+incdir+dv/reconfig
-GNUM_SM=16
-GNUM_SLICE=16
-GVARIANT=0
--top-module tb
dv/coverage/pbl_reconfig_cover.sv
