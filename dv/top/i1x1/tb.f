// Variant I, 1 SM x 1 slice, 64 sets per slice
// build-cost: 250
// build-memory: 2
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
-GNUM_SM=1
-GNUM_SLICE=1
-GSLICE_SETS=64
-GVARIANT=1
--top-module tb
dv/coverage/pbl_l1_cover.sv
dv/coverage/pbl_core_cover.sv
dv/coverage/pbl_l2_back_cover.sv
dv/coverage/pbl_l2_atomic_cover.sv
dv/coverage/pbl_l2_slice_cover.sv
dv/coverage/pbl_reconfig_cover.sv
dv/coverage/pbl_l2_sys_cover.sv
