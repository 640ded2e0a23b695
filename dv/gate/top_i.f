// Variant I gate level, 4 SM x 4 slice, 64 sets per slice
// cxx-opt: -O0
// timeout-scale: 12
-f rtl/pbl_rtl.f
dv/top/waivers.vlt
dv/gate/gate.vlt
build/gate/cells/asap7_cells.v
build/gate/i/l1/pbl_l1.v
build/gate/i/l2_slice/pbl_l2_slice.v
build/gate/i/xbar/pbl_xbar.v
build/gate/i/regs/pbl_regs.v
build/gate/i/reconfig/pbl_reconfig.v
build/gate/i/sys_i/pbl_sys_i.v
dv/gate/pbl_gate_ram_sp.sv
dv/gate/pbl_gate_ram_2p.sv
dv/gate/pbl_gate_macros.sv
dv/common/pbl_tb_pkg.sv
dv/common/pbl_ref_model.sv
dv/common/pbl_sm_bfm.sv
dv/common/pbl_mem_model.sv
dv/common/pbl_apb_bfm.sv
dv/common/pbl_host_axi_bfm.sv
dv/common/pbl_ace_slave_model.sv
dv/top/tb.sv
+incdir+dv/top
-GNUM_SM=4
-GNUM_SLICE=4
-GSLICE_SETS=64
-GVARIANT=1
--top-module tb
