[tasks]
max4

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G MAX_CREDIT=4 --top pbl_credit_formal pbl_fifo.sv pbl_credit.sv pbl_credit_formal.sv
prep -top pbl_credit_formal

[files]
rtl/common/pbl_fifo.sv
rtl/common/pbl_credit.sv
dv/formal/pbl_credit_formal.sv
dv/formal/pbl_formal_reset.svh
