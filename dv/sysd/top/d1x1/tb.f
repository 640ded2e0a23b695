// Host port through pbl_top_d, 1 SM x 1 slice, 64 sets per slice
// build-cost: 250
// build-memory: 2
-f rtl/pbl_rtl.f
rtl/top/pbl_top_d.sv
dv/sysd/waivers.vlt
dv/top/waivers.vlt
dv/common/pbl_tb_pkg.sv
dv/common/pbl_ref_model.sv
dv/common/pbl_mem_model.sv
dv/common/pbl_sm_bfm.sv
dv/common/pbl_host_axi_bfm.sv
dv/sysd/pbl_sysd_tb_pkg.sv
dv/sysd/pbl_sysd_axi_bfm.sv
dv/sysd/top/tb.sv
+incdir+dv/sysd/top
--top-module tb
dv/coverage/pbl_l1_cover.sv
dv/coverage/pbl_core_cover.sv
dv/coverage/pbl_l2_back_cover.sv
dv/coverage/pbl_l2_atomic_cover.sv
dv/coverage/pbl_l2_slice_cover.sv
dv/coverage/pbl_sys_d_cover.sv
dv/coverage/pbl_reconfig_cover.sv
dv/coverage/pbl_core_host_cover.sv
