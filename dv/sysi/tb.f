// System-port block master unit testbench, four slices
// build-cost: 35
// cxx-opt: -O0
-f rtl/pbl_rtl.f
--timescale 1ns/1ps
dv/sysi/tb.vlt
dv/sysi/tb.sv
--top-module tb
