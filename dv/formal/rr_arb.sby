[tasks]
n4
n5

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
n4: read_slang -D SYNTHESIS -G N=4 --top pbl_rr_arb_formal pbl_rr_arb.sv pbl_rr_arb_formal.sv
n5: read_slang -D SYNTHESIS -G N=5 --top pbl_rr_arb_formal pbl_rr_arb.sv pbl_rr_arb_formal.sv
prep -top pbl_rr_arb_formal

[files]
rtl/common/pbl_rr_arb.sv
dv/formal/pbl_rr_arb_formal.sv
dv/formal/pbl_formal_reset.svh
