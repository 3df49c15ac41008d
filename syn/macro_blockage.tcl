# ----------------------------------------------------------------------------
# macro_blockage.tcl : route macro pins on their own layer
# ----------------------------------------------------------------------------
# Sourced after the power grid. A macro pin that the router reaches with a
# via from the layer above leaves the via's landing pad within the spacing
# of the macro's own rail ends, 0.024 um from the pin. A routing blockage on
# the layer above, over the pin column of every macro with its pins on one
# edge, makes the router reach those pins along their own layer from outside
# the macro. The blockage stands 0.1 um beyond the column on both sides and
# runs the full height of the macro.

source [file join [file dirname [file normalize [info script]]] macro_edges.tcl]

set block     [ord::get_db_block]
set margin    [expr {round(0.1 * [$block getDbUnitsPerMicron])}]
set clearance [expr {round(0.2 * [$block getDbUnitsPerMicron])}]

# Power grid shapes of a layer as boxes
proc supply_boxes {block layer} {
  set boxes {}
  foreach net [$block getNets] {
    if {[$net getSigType] ne "POWER" && [$net getSigType] ne "GROUND"} {
      continue
    }
    foreach swire [$net getSWires] {
      foreach box [$swire getWires] {
        if {![$box isVia] && [$box getTechLayer] eq $layer} {
          lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
        }
      }
    }
  }
  return $boxes
}

set blocked 0
foreach inst [$block getInsts] {
  set column [macro_pin_column $inst]
  if {$column eq ""} {
    continue
  }
  lassign $column pin_low pin_high above
  set box [$inst getBBox]

  if {![info exists supplies($above)]} {
    set supplies($above) [supply_boxes $block $above]
  }

  # A supply stripe near the column blocks the layer there already, and a
  # blockage beside it would break the stripe's spacing, so that column is
  # left as it is.
  set low [expr {$pin_low - $margin}]
  set high [expr {$pin_high + $margin}]
  set crossed 0
  foreach supply $supplies($above) {
    lassign $supply x_low y_low x_high y_high
    if {$y_high > [$box yMin] && $y_low < [$box yMax] &&
        $x_high + $clearance > $low && $x_low - $clearance < $high} {
      set crossed 1
      break
    }
  }
  if {$crossed} {
    continue
  }

  odb::dbObstruction_create $block $above $low [$box yMin] $high [$box yMax]
  incr blocked
}
puts "macro_blockage: $blocked pin columns blocked on the layer above"
