# ----------------------------------------------------------------------------
# macro_edges.tcl : pin column of an edge-pinned macro
# ----------------------------------------------------------------------------

# For a macro with every signal pin on one vertical edge, on a horizontal
# layer, gives the pin span in x and the routing layer above the pins, and
# an empty list for any other instance.
proc macro_pin_column {inst} {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    return {}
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
    return {}
  }

  # Pins on one vertical edge only
  set box [$inst getBBox]
  if {$pin_high - $pin_low > [$master getWidth] / 4} {
    return {}
  }
  if {$pin_low != [$box xMin] && $pin_high != [$box xMax]} {
    return {}
  }
  set above [[ord::get_db_tech] findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  if {$above eq "NULL" || $above eq ""} {
    return {}
  }
  return [list $pin_low $pin_high $above]
}
