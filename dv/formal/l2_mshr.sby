[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top pbl_l2_mshr_formal pbl_pkg.sv pbl_l2_tag_pkg.sv pbl_fifo.sv pbl_sram_2p.sv pbl_l2_mshr.sv pbl_l2_mshr_formal.sv
prep -top pbl_l2_mshr_formal

[files]
rtl/common/pbl_pkg.sv
rtl/l2/pbl_l2_tag_pkg.sv
rtl/common/pbl_fifo.sv
rtl/common/pbl_sram_2p.sv
rtl/l2/pbl_l2_mshr.sv
dv/formal/pbl_l2_mshr_formal.sv
dv/formal/pbl_formal_reset.svh
