[tasks]
order
cover

[options]
order: mode prove
order: depth 4
cover: mode cover
cover: depth 20
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top pbl_xbar_out_formal pbl_pkg.sv pbl_rr_arb.sv pbl_xbar_out.sv pbl_xbar_out_formal.sv
prep -top pbl_xbar_out_formal

[files]
rtl/common/pbl_pkg.sv
rtl/common/pbl_rr_arb.sv
rtl/xbar/pbl_xbar_out.sv
dv/formal/pbl_xbar_out_formal.sv
dv/formal/pbl_formal_reset.svh
