# ----------------------------------------------------------------------------
# macro_pins.tcl : centre macro pins between the tracks above
# ----------------------------------------------------------------------------
# The register-file macros have their pins on one edge, on the layer of their
# power rails and 0.024 um from the rail ends. Where a track of the layer
# above overlaps a pin, the router drops its access via onto it, and the via's
# landing pad comes within the wide-metal spacing of the rails. Each macro is
# therefore moved sideways, by at most half a track pitch, so that its pins
# lie midway between two tracks and are reached on their own layer.

set block [ord::get_db_block]
set tech  [ord::get_db_tech]
set core  [$block getCoreArea]

# Track grid of a layer as origin and pitch
proc macro_track_grid {block layer} {
  set tracks [[$block findTrackGrid $layer] getGridX]
  return [list [lindex $tracks 0] [expr {[lindex $tracks 1] - [lindex $tracks 0]}]]
}

set moved 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # Signal pin span
  set pin_low ""
  set pin_high ""
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        set pin_layer [$shape getTechLayer]
      }
    }
    set rect [$iterm getBBox]
    if {$pin_low eq "" || [$rect xMin] < $pin_low} {
      set pin_low [$rect xMin]
    }
    if {$pin_high eq "" || [$rect xMax] > $pin_high} {
      set pin_high [$rect xMax]
    }
  }
  if {$pin_layer eq "" || [$pin_layer getDirection] ne "HORIZONTAL"} {
    continue
  }

  # Pins on one vertical edge only
  set box [$inst getBBox]
  if {$pin_high - $pin_low > [$master getWidth] / 4} {
    continue
  }
  if {$pin_low != [$box xMin] && $pin_high != [$box xMax]} {
    continue
  }
  set above [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  if {$above eq "NULL" || $above eq ""} {
    continue
  }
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
