`verilator_config
// Testbench arithmetic mixes int and longint addresses on purpose
lint_off -rule WIDTHEXPAND -file "*dv/*"
lint_off -rule WIDTHTRUNC -file "*dv/*"
// Testbench processes update shared package state with blocking assignments
lint_off -rule BLKSEQ -file "*dv/*"
// Models take whole request structs and wide buses and use only some fields
lint_off -rule UNUSEDSIGNAL -file "*dv/*"
// Testbench state starts at declared values and is then updated by processes
lint_off -rule PROCASSINIT -file "*dv/*"
// One model of each L1 and slice serves every instance
no_inline -module "pbl_l1"
// Coverage is counted on the RTL and the cover modules only
coverage_off -file "*dv/top/*"
coverage_off -file "*dv/common/*"
