[tasks]
fence_d
fence_i

[options]
mode prove
depth 4
timeout 240

[engines]
smtbmc bitwuzla

[script]
fence_d: read_slang -D SYNTHESIS -G VARIANT=VARIANT_D --top pbl_l1_fence_formal pbl_pkg.sv pbl_l1_pkg.sv pbl_l1_fence.sv pbl_l1_lines.sv pbl_l1_fence_formal.sv
fence_i: read_slang -D SYNTHESIS -G VARIANT=VARIANT_I --top pbl_l1_fence_formal pbl_pkg.sv pbl_l1_pkg.sv pbl_l1_fence.sv pbl_l1_lines.sv pbl_l1_fence_formal.sv
prep -top pbl_l1_fence_formal

[files]
rtl/common/pbl_pkg.sv
rtl/l1/pbl_l1_pkg.sv
rtl/l1/pbl_l1_fence.sv
rtl/l1/pbl_l1_lines.sv
dv/formal/pbl_l1_fence_formal.sv
dv/formal/pbl_formal_reset.svh
