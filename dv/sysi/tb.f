// System-port block master unit testbench, four slices
-f rtl/pbl_rtl.f
--timescale 1ns/1ps
dv/sysi/tb.vlt
dv/sysi/tb.sv
--top-module tb
