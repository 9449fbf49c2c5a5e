# Macro array

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set core [$block getCoreArea]
set units [$block getDbUnitsPerMicron]
set channel [expr {round($::env(BSR_MACRO_CHANNEL) * $units)}]

# Collect the macros by name
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
puts "macros: [llength $macros] to place in rows"

# Find the grids that the pins and placement sites lie on
set layer [$tech findLayer M4]
set grid [$block findTrackGrid $layer]
set track_origin [lindex [$grid getGridY] 0]
set track_pitch [expr {[lindex [$grid getGridY] 1] - $track_origin}]
set x_step [expr {round(0.432 * $units)}]

proc bsr_pin_offset {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        return [expr {([$box yMin] + [$box yMax]) / 2}]
      }
    }
  }
  return 0
}

proc bsr_pin_gap {master layer} {
  set pin_edge ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $layer && ($pin_edge eq "" || [$box xMax] > $pin_edge)} {
          set pin_edge [$box xMax]
        }
      }
    }
  }
  set obstruction_edge ""
  foreach box [$master getObstructions] {
    if {[$box getTechLayer] eq $layer && ($obstruction_edge eq "" || [$box xMin] < $obstruction_edge)} {
      set obstruction_edge [$box xMin]
    }
  }
  if {$pin_edge eq "" || $obstruction_edge eq "" || $obstruction_edge <= $pin_edge} {
    return {}
  }
  return [list $pin_edge $obstruction_edge]
}

# Place each macro unrotated, so that its pin edge faces a channel on the
# left. The fakeregfile macros have every pin on one edge at a 0.144 um
# pitch, and the router cannot reach those pins beside another macro.
set x [expr {[$core xMin] + $channel}]
set y [$core yMin]
set row_height 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  if {$x + $width > [$core xMax]} {
    set x [expr {[$core xMin] + $channel}]
    set y [expr {$y + $row_height + $channel / 2}]
    set row_height 0
  }
  set x [expr {(($x + $x_step - 1) / $x_step) * $x_step}]
  set pin [bsr_pin_offset $master]
  set shift [expr {($track_origin - $y - $pin) % $track_pitch}]
  set y_pin [expr {$y + $shift}]
  if {$x + $width > [$core xMax] || $y_pin + $height > [$core yMax]} {
    puts "macros: ERROR [$inst getName] does not fit in the core"
    exit 1
  }
  $inst setPlacementStatus PLACED
  $inst setOrient R0
  $inst setLocation $x $y_pin
  $inst setPlacementStatus FIRM

  # Close the pin layer between the pins and the obstruction of the macro.
  # The fakeregfile models leave M4 open there beside the ends of their
  # power straps, and the router ran signal wires into that strip.
  set gap [bsr_pin_gap $master $layer]
  if {[llength $gap] == 2} {
    odb::dbObstruction_create $block $layer [expr {$x + [lindex $gap 0]}] $y_pin \
      [expr {$x + [lindex $gap 1]}] [expr {$y_pin + $height}]
  }

  # Keep cells off the pins. The blockage is soft, so that the end cap cells
  # of the rows that the macro cuts may stay beside it.
  set blockage [odb::dbBlockage_create $block [expr {$x - $channel / 2}] $y_pin $x \
    [expr {$y_pin + $height}]]
  $blockage setSoft
  set x [expr {$x + $width + $channel}]
  if {$height + $shift > $row_height} {
    set row_height [expr {$height + $shift}]
  }
}
