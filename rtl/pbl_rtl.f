rtl/common/pbl_pkg.sv
-y rtl/common
-y rtl/l1
-y rtl/xbar
-y rtl/l2
-y rtl/top
+libext+.sv
