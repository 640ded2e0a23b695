# =============================================================================
# synth.tcl
# Unit synthesis to ASAP7 cells with SRAM macros
# =============================================================================

yosys -import

set top       $::env(SYN_TOP)
set out_dir   $::env(SYN_OUT)
set lib_dir   $::env(SYN_LIB_DIR)
set macro_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set period    $::env(SYN_PERIOD)

# Sorted, because Yosys merged the cell libraries for abc without the
# inverters and buffers when INVBUF came first, and abc then mapped wrong logic
set cell_libs [lsort [glob $lib_dir/asap7sc7p5t_*.lib]]
set seq_lib   $macro_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macro_libs [lsort [concat [glob $macro_dir/fakeram7_*.lib] [glob $macro_dir/fakeregfile_*.lib]]]

set lib_args {}
foreach lib [concat $cell_libs [list $seq_lib]] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Read
# -----------------------------------------------------------------------------
foreach lib [concat $cell_libs [list $seq_lib] $macro_libs] {
  read_liberty -lib $lib
}
read_slang -D PBL_MACROS --keep-hierarchy -f rtl/pbl_rtl.f $::env(SYN_FILE) --top $top \
  {*}$::env(SYN_PARAMS)
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
# The hierarchy is kept until after mapping, so that SHARE and ABC see one
# module at a time. ABC on the flattened crossbar needs more than 12 GB.
synth -top $top -noabc
chformal -remove
delete t:\$print
opt -purge

# Name each cell after the net it drives, so timing reports name registers
yosys rename -wire

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

abc -script syn/abc.script {*}$lib_args \
  {*}$dont_use_args -constr $out_dir/abc.constr -D $period
flatten
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
tee -o $out_dir/check.txt check -assert -mapped
tee -o $out_dir/stat.txt stat {*}$lib_args
tee -q -o $out_dir/stat.json stat -json {*}$lib_args
write_verilog -noattr $out_dir/$top.v
