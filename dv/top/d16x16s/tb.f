// Variant D, 16 SM x 16 slice, 64 sets per slice
// Compiled at -O0 whole: its two CI tests gain less from -O1 than the -O1 compile of sixteen
// L1 and slice instances costs
// build-cost: 1200
// build-memory: 6
// build-jobs: 4
// run-memory: 1
// timeout-scale: 4
// cxx-opt: -O0
// coverage: off, the 4 x 4 and unit benches hit every line, branch and cover point that it hits
-f rtl/pbl_rtl.f
dv/top/waivers.vlt
dv/common/pbl_tb_pkg.sv
dv/common/pbl_ref_model.sv
dv/common/pbl_sm_bfm.sv
dv/common/pbl_mem_model.sv
dv/common/pbl_apb_bfm.sv
dv/common/pbl_host_axi_bfm.sv
dv/common/pbl_ace_slave_model.sv
dv/top/tb.sv
+incdir+dv/top
-GNUM_SM=16
-GNUM_SLICE=16
-GSLICE_SETS=64
-GVARIANT=0
--top-module tb
dv/coverage/pbl_l1_cover.sv
dv/coverage/pbl_core_cover.sv
dv/coverage/pbl_l2_back_cover.sv
dv/coverage/pbl_l2_atomic_cover.sv
dv/coverage/pbl_l2_slice_cover.sv
dv/coverage/pbl_sys_d_cover.sv
dv/coverage/pbl_reconfig_cover.sv
dv/coverage/pbl_core_host_cover.sv
