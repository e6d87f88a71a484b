# MACRO PIN EDGES
# The macros' M4 supply straps start 48 nm inside the pin edge, and the pad of a via
# dropped onto a pin reaches into the 72 nm that they need. M5 is blocked over each pin
# edge so that pins are entered along M4, and the blockage keeps 72 nm off the stripes
# of the power grid, which the router checks it against as if it were metal.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set pin_layer [$tech findLayer M4]
set blocked_layer [$tech findLayer M5]
set clearance [ord::microns_to_dbu 0.072]

# SUPPLY STRIPES
set stripes {}
foreach net [$block getNets] {
  if { ![$net isSpecial] } {
    continue
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if { ![$box isVia] && [$box getTechLayer] eq $blocked_layer } {
        lappend stripes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      }
    }
  }
}

# BLOCKAGES
set edges 0
set pieces 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }

  # span of the signal pins on M4
  set span {}
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] in {POWER GROUND} } {
      continue
    }
    set on_pin_layer 0
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        if { [$shape getTechLayer] eq $pin_layer } {
          set on_pin_layer 1
        }
      }
    }
    if { !$on_pin_layer } {
      continue
    }
    set box [$iterm getBBox]
    if { $span eq {} } {
      set span [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    } else {
      lassign $span x_low y_low x_high y_high
      set span [list [expr { min($x_low, [$box xMin]) }] [expr { min($y_low, [$box yMin]) }] \
                  [expr { max($x_high, [$box xMax]) }] [expr { max($y_high, [$box yMax]) }]]
    }
  }
  if { $span eq {} } {
    continue
  }
  lassign $span x_low y_low x_high y_high
  set x_low [expr { $x_low - $clearance }]
  set y_low [expr { $y_low - $clearance }]
  set x_high [expr { $x_high + $clearance }]
  set y_high [expr { $y_high + $clearance }]

  # gaps between the stripes that cross the span
  set gaps [list [list $x_low $x_high]]
  foreach stripe $stripes {
    lassign $stripe stripe_x_low stripe_y_low stripe_x_high stripe_y_high
    if { $stripe_y_high <= $y_low || $stripe_y_low >= $y_high } {
      continue
    }
    set stripe_x_low [expr { $stripe_x_low - $clearance }]
    set stripe_x_high [expr { $stripe_x_high + $clearance }]
    set remaining {}
    foreach gap $gaps {
      lassign $gap gap_low gap_high
      if { $stripe_x_high <= $gap_low || $stripe_x_low >= $gap_high } {
        lappend remaining $gap
        continue
      }
      if { $stripe_x_low > $gap_low } {
        lappend remaining [list $gap_low $stripe_x_low]
      }
      if { $stripe_x_high < $gap_high } {
        lappend remaining [list $stripe_x_high $gap_high]
      }
    }
    set gaps $remaining
  }

  foreach gap $gaps {
    lassign $gap gap_low gap_high
    odb::dbObstruction_create $block $blocked_layer $gap_low $y_low $gap_high $y_high
    incr pieces
  }
  incr edges
}
puts "Blocked M5 over the pin edges of $edges macros in $pieces pieces"
