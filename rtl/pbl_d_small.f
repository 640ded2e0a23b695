-f rtl/pbl_rtl.f
rtl/top/pbl_top_d.sv
-GNUM_SM=4
-GNUM_SLICE=4
-GSLICE_SETS=64
