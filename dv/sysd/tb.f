// Host port unit bench
// build-cost: 70
// cxx-opt: -O0
-f rtl/pbl_rtl.f
dv/sysd/waivers.vlt
dv/common/pbl_tb_pkg.sv
dv/sysd/pbl_sysd_tb_pkg.sv
dv/sysd/pbl_sysd_xbar_model.sv
dv/sysd/pbl_sysd_axi_bfm.sv
dv/sysd/tb.sv
+incdir+dv/sysd
--top-module tb
dv/coverage/pbl_sys_d_cover.sv
