# =============================================================================
# flops.tcl
# Flip-flop and macro count per sub-unit
# =============================================================================

yosys -import

set top     $::env(SYN_TOP)
set out_dir $::env(SYN_OUT)
set nldm    $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

foreach lib [concat [glob $nldm/fakeram7_*.lib] [glob $nldm/fakeregfile_*.lib]] {
  read_liberty -lib $lib
}
read_slang -D PBL_MACROS --keep-hierarchy -f rtl/pbl_rtl.f $::env(SYN_FILE) --top $top \
  {*}$::env(SYN_PARAMS)
hierarchy -check -top $top

# Flop arrays become single-bit flops, with no logic mapping
yosys proc
opt_clean
memory_map
opt_clean
simplemap t:\$*dff* t:\$*dffe*
opt_clean

# -----------------------------------------------------------------------------
# Counts
# -----------------------------------------------------------------------------
proc count {pattern} {
  tee -q -o /tmp/pbl_flops_[pid].txt select -count $pattern
  set file [open /tmp/pbl_flops_[pid].txt]
  set words [split [string trim [read $file]]]
  close $file
  return [lindex $words 0]
}

# Instance modules are named after their path, so a path pattern selects a
# whole subtree.
proc children {module} {
  tee -q -o /tmp/pbl_flops_[pid].txt select -list $module/t:pbl_*
  set file [open /tmp/pbl_flops_[pid].txt]
  set names [split [string trim [read $file]] "\n"]
  close $file
  set result {}
  foreach name $names {
    if {$name ne ""} {
      lappend result [lindex [split $name /] 1]
    }
  }
  return $result
}

# Three levels below the top, leaving out instances with neither
proc report_tree {report module path depth} {
  foreach child [children $module] {
    set sub $path.$child
    set flops [count "*$sub*/t:\$_DFF_P_"]
    set macros [count "*$sub*/t:fake*"]
    if {$flops > 0 || $macros > 0} {
      set indent [string repeat "  " $depth]
      puts $report [format "%-40s %8s %7s" $indent$child $flops $macros]
      if {$depth < 3} {
        report_tree $report "*\$$sub" $sub [expr {$depth + 1}]
      }
    }
  }
}

set report [open $out_dir/flops.txt w]
puts $report [format "%-40s %8s %7s" "instance" "flops" "macros"]
puts $report [format "%-40s %8s %7s" $top [count "*$top*/t:\$_DFF_P_"] [count "*$top*/t:fake*"]]
report_tree $report $top $top 1
close $report
file delete /tmp/pbl_flops_[pid].txt
