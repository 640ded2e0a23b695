// Sequencer testbench, variant I, 4 SMs, 4 slices
// build-cost: 60
// cxx-opt: -O0
-f rtl/pbl_rtl.f
dv/reconfig/waivers.vlt
dv/common/pbl_tb_pkg.sv
dv/reconfig/pbl_rc_tb_pkg.sv
dv/reconfig/pbl_rc_env.sv
dv/reconfig/tb.sv
+incdir+dv/reconfig
-GNUM_SM=4
-GNUM_SLICE=4
-GVARIANT=1
--top-module tb
dv/coverage/pbl_reconfig_cover.sv
