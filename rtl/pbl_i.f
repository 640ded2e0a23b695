-f rtl/pbl_rtl.f
rtl/top/pbl_top_i.sv
