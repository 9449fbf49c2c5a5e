# Layout figures per unit

proc bsr_capture {args} {
  sta::redirect_string_begin
  {*}$args
  return [sta::redirect_string_end]
}

set figures_file [open $::env(REPORTS_DIR)/6_figures.rpt w]
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check path_delay} {setup max hold min} {
    set text [bsr_capture report_checks -path_delay $path_delay -corner $corner -format slack_only]
    set worst ""
    foreach {line group slack} [regexp -all -inline -line {^(\S+)\s+(-?[0-9]+\.[0-9]+)$} $text] {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      puts stderr "figures: no $check slack at $corner in: $text"
      exit 1
    }
    puts $figures_file "slack $corner $check $worst"
  }
}

# Area and utilization
set text [bsr_capture report_design_area]
if {![regexp {Design area\s+([0-9.]+)\s+um\^2\s+([0-9.]+)% utilization} $text -> area utilization]} {
  regexp {Design area\s+([0-9.]+)\s+\S+\s+([0-9.]+)%} $text -> area utilization
}
if {![info exists area]} {
  puts stderr "figures: design area not understood: $text"
  exit 1
}
puts $figures_file "area $area"
puts $figures_file "utilization $utilization"

# Macros and logic cells
set macros 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}
puts $figures_file "macros $macros"
puts $figures_file "cells $cells"

# Wire length and nets left open
set length 0
set signal_nets 0
set open_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  set wire [$net getWire]
  if {$wire eq "NULL" || $wire eq ""} {
    incr open_nets
    continue
  }
  incr length [$wire getLength]
}
puts $figures_file "wire_length [format %.1f [expr {double($length) / $units}]]"
puts $figures_file "signal_nets $signal_nets"
puts $figures_file "open_nets $open_nets"
close $figures_file
