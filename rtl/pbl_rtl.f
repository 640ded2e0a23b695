rtl/common/pbl_pkg.sv
rtl/l1/pbl_l1_pkg.sv
rtl/l2/pbl_l2_tag_pkg.sv
rtl/l2/pbl_l2_data_pkg.sv
rtl/sys/pbl_sys_d_pkg.sv
rtl/top/pbl_reconfig_pkg.sv
-y rtl/common
-y rtl/l1
-y rtl/xbar
-y rtl/l2
-y rtl/top
-y rtl/sys
+libext+.sv
