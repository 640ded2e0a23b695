[tasks]
order

[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top pbl_xbar_in_formal pbl_pkg.sv pbl_fifo.sv pbl_sram_2p.sv pbl_xbar_in.sv pbl_xbar_in_formal.sv
prep -top pbl_xbar_in_formal

[files]
rtl/common/pbl_pkg.sv
rtl/common/pbl_fifo.sv
rtl/common/pbl_sram_2p.sv
rtl/xbar/pbl_xbar_in.sv
dv/formal/pbl_xbar_in_formal.sv
dv/formal/pbl_formal_reset.svh
