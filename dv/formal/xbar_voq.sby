[tasks]
order

[options]
mode prove
timeout 240
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -G NUM_DST=3 -G DEPTH=4 --top pbl_xbar_voq_formal pbl_pkg.sv pbl_sram_2p.sv pbl_xbar_voq.sv pbl_xbar_voq_formal.sv
prep -top pbl_xbar_voq_formal

[files]
rtl/common/pbl_pkg.sv
rtl/common/pbl_sram_2p.sv
rtl/xbar/pbl_xbar_voq.sv
dv/formal/pbl_xbar_voq_formal.sv
dv/formal/pbl_formal_reset.svh
