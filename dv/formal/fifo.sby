[tasks]
depth4
depth6

[options]
mode prove
timeout 240
depth 1

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -D SYNTHESIS -G DEPTH=4 --top pbl_fifo_formal pbl_fifo.sv pbl_fifo_formal.sv
depth6: read_slang -D SYNTHESIS -G DEPTH=6 --top pbl_fifo_formal pbl_fifo.sv pbl_fifo_formal.sv
prep -top pbl_fifo_formal

[files]
rtl/common/pbl_fifo.sv
dv/formal/pbl_fifo_formal.sv
dv/formal/pbl_formal_reset.svh
