# ----------------------------------------------------------------------------
# macro_pins.tcl : centre macro pins between the tracks above
# ----------------------------------------------------------------------------
# The register-file macros have their pins on one edge, on the layer of their
# power rails and 0.024 um from the rail ends. Where a track of the layer
# above overlaps a pin, the router drops its access via onto it, and the via's
# landing pad comes within the wide-metal spacing of the rails. Each macro is
# therefore moved sideways, by at most half a track pitch, so that its pins
# lie midway between two tracks and are reached on their own layer.

source [file join [file dirname [file normalize [info script]]] macro_edges.tcl]

set block [ord::get_db_block]
set core  [$block getCoreArea]

# Track grid of a layer as origin and pitch
proc macro_track_grid {block layer} {
  set tracks [[$block findTrackGrid $layer] getGridX]
  return [list [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
}

set moved 0
foreach inst [$block getInsts] {
  set column [macro_pin_column $inst]
  if {$column eq ""} {
    continue
  }
  lassign $column pin_low pin_high above
  set box [$inst getBBox]
  lassign [macro_track_grid $block $above] origin pitch

  # Shift that puts the pin centre midway between tracks
  set centre [expr {($pin_low + $pin_high) / 2}]
  set phase [expr {($centre - $origin - $pitch / 2) % $pitch}]
  if {$phase <= $pitch / 2} {
    set shift [expr {-$phase}]
  } else {
    set shift [expr {$pitch - $phase}]
  }
  if {[$box xMin] + $shift < [$core xMin]} {
    incr shift $pitch
  } elseif {[$box xMax] + $shift > [$core xMax]} {
    incr shift -$pitch
  }
  if {$shift == 0} {
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}
puts "macro_pins: $moved macros moved to centre their pins between tracks"
