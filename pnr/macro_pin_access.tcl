# Via keep-out at the pin edge of macros whose own supply rails crowd their pins

# The 128x64 register file's M4 rails start 0.024 um past its M4 pins, and its M4
# obstruction only at 0.1 um, so the router dropped vias on and beside the pins whose
# pads always came too close to a rail. We block the via layer over that strip, so
# that every pin is reached by an M4 wire from outside the macro.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]

# Clearance that a via pad centred on a pin needs to the nearest rail
proc via_clearance {tech pin_layer} {
  set cut [$pin_layer getUpperLayer]
  set reach 0
  foreach via [$tech getVias] {
    set bottom [$via getBottomLayer]
    if {$bottom eq "NULL" || [$bottom getName] ne [$pin_layer getName]} {
      continue
    }
    foreach box [$via getBoxes] {
      if {[$box getTechLayer] ne "NULL" && [[$box getTechLayer] getName] eq [$pin_layer getName]} {
        set reach [expr {max($reach, max(abs([$box xMin]), abs([$box xMax])))}]
      }
    }
  }
  return [list $cut [expr {$reach + [$pin_layer getSpacing]}]]
}

# Pin edge strip of a master, in its own coordinates, or {} where the rails keep clear
proc crowded_strip {master tech} {
  set pins {}
  set rails {}
  set pin_layer ""
  foreach mterm [$master getMTerms] {
    set supply [expr {[$mterm getSigType] in {POWER GROUND}}]
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL"} {
          continue
        }
        if {$supply} {
          lappend rails [list [$layer getName] [$box xMin] [$box xMax]]
        } else {
          lappend pins [list [$layer getName] [$box xMin] [$box xMax]]
          set pin_layer $layer
        }
      }
    }
  }
  if {$pin_layer eq ""} {
    return {}
  }
  set name [$pin_layer getName]

  # Pins on the left edge of the master only, as the register files have them
  set pin_right 0
  foreach pin $pins {
    lassign $pin layer x_min x_max
    if {$layer ne $name || $x_min != 0} {
      return {}
    }
    set pin_right [expr {max($pin_right, $x_max)}]
  }
  set rail_left [$master getWidth]
  foreach rail $rails {
    lassign $rail layer x_min x_max
    if {$layer eq $name} {
      set rail_left [expr {min($rail_left, $x_min)}]
    }
  }

  # Up to where the master's own obstruction on the pin layer begins
  set strip_right $rail_left
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if {$layer ne "NULL" && [$layer getName] eq $name} {
      set strip_right [expr {max($strip_right, [$box xMin])}]
    }
  }

  lassign [via_clearance $tech $pin_layer] cut clearance
  set pin_centre [expr {$pin_right / 2}]
  if {$rail_left - $pin_centre >= $clearance} {
    return {}
  }
  return [list $cut $strip_right]
}

set strips [dict create]
set count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$master getName]
  if {![dict exists $strips $name]} {
    dict set strips $name [crowded_strip $master $tech]
  }
  set strip [dict get $strips $name]
  if {$strip eq {}} {
    continue
  }
  lassign $strip cut depth

  # The pin edge is the left side unless the macro is mirrored about the y axis
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set x_min [$box xMin]
    set x_max [expr {[$box xMin] + $depth}]
  } elseif {[$inst getOrient] in {MY R180}} {
    set x_min [expr {[$box xMax] - $depth}]
    set x_max [$box xMax]
  } else {
    error "macro_pin_access.tcl: [$inst getName] is turned [$inst getOrient], so its pins are off the M4 direction"
  }
  odb::dbObstruction_create $block $cut $x_min [$box yMin] $x_max [$box yMax]
  incr count
}
puts "Via keep-outs at the pin edges of $count macros"
dict for {name strip} $strips {
  if {$strip ne {}} {
    puts "  $name: [[lindex $strip 0] getName] blocked [expr {double([lindex $strip 1]) / $dbu}] um in from the pin edge"
  }
}
