[tasks]
safety
progress

[options]
mode prove
timeout 240
progress: depth 18

[engines]
safety: abc pdr
progress: smtbmc bitwuzla

[script]
safety: read_slang -D SYNTHESIS --top pbl_xbar_alloc_formal pbl_pkg.sv pbl_xbar_alloc.sv pbl_xbar_alloc_formal.sv
progress: read_slang -D SYNTHESIS -G DRAIN_ALL=1 -G OUT_CREDIT=8 -G WAIT_BOUND=10 --top pbl_xbar_alloc_formal pbl_pkg.sv pbl_xbar_alloc.sv pbl_xbar_alloc_formal.sv
prep -top pbl_xbar_alloc_formal

[files]
rtl/common/pbl_pkg.sv
rtl/xbar/pbl_xbar_alloc.sv
dv/formal/pbl_xbar_alloc_formal.sv
dv/formal/pbl_formal_reset.svh
