# Synthesis of one top with reports
#
# Usage: gatesyn tools/synth.tcl FILELIST TOP BUILD_DIR SDC THREADS MEMORY_BITS LIB...

if {[llength $argv] < 7} {
  puts stderr "usage: gatesyn tools/synth.tcl FILELIST TOP BUILD_DIR SDC THREADS MEMORY_BITS LIB..."
  exit 2
}
lassign $argv filelist top build_dir sdc threads memory_bits
set libs [lrange $argv 6 end]
set report_dir $build_dir/reports
file mkdir $report_dir

# Read the libraries, standard cells first so that they set the time unit
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Split the file list into folders, macros and sources
set includes {}
set defines {}
set sources {}
set channel [open $filelist]
foreach line [split [read $channel] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match +incdir+* $line]} {
    foreach folder [split [string trim [string range $line 8 end] +] +] {
      lappend includes -include $folder
    }
  } elseif {[string match +define+* $line]} {
    foreach name [split [string trim [string range $line 8 end] +] +] {
      lappend defines -define $name
    }
  } elseif {[string match -* $line] || [string match +* $line]} {
    puts stderr "synth: option $line of $filelist is not understood"
    exit 2
  } else {
    lappend sources $line
  }
}
close $channel

# Keep register polarity so that equivalence checks can pair registers
set_design_rules -same_polarity
set_thread_count $threads
set_memory_limit $memory_bits
# Override top parameters for reduced sizes
set parameters {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach setting $::env(SYNTH_PARAMETERS) {
    lappend parameters -parameter $setting
  }
}
read_rtl -top $top {*}$includes {*}$defines {*}$parameters {*}$sources
read_sdc $sdc

# Keep a reference and the inner stages when an equivalence check follows
if {[info exists ::env(EQUIV_REFERENCE)]} {
  file mkdir [file dirname $::env(EQUIV_REFERENCE)]
  write_reference $::env(EQUIV_REFERENCE)
}
if {[info exists ::env(EQUIV_STAGES)]} {
  file mkdir $::env(EQUIV_STAGES)
  synthesize -stages $::env(EQUIV_STAGES)
} else {
  synthesize
}

# Write the netlist and the reports
write_netlist $build_dir/$top.v
report_results > $report_dir/results.rpt
report_memories > $report_dir/memories.rpt
report_cell_usage -flat > $report_dir/cells.rpt
report_checks -path_count 200 -format end > $report_dir/endpoints.rpt
report_checks -path_count 50 > $report_dir/paths.rpt
report_estimate -path_count 4 > $report_dir/estimate.rpt
