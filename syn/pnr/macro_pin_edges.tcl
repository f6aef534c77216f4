# Routing blockage over the RAM macros' pin edges

# Block the routing layer above every macro pin column, so that the router reaches each pin
# along the pin's own layer from outside the macro. The RAM macros' M4 pins end 24 nm from their
# own M4 rails, and the enclosure and area patch of a via dropped onto a pin reach those rails.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set outside [expr {round(0.048 * $dbu)}]
set inside [expr {round(0.100 * $dbu)}]
set blockages 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set edges [dict create]

  # Gather the signal and clock pins by the macro edge they sit on
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        set layer [$shape getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set pin [$iterm getBBox]
        set distances [list \
          left [expr {[$pin xMin] - [$box xMin]}] \
          right [expr {[$box xMax] - [$pin xMax]}] \
          bottom [expr {[$pin yMin] - [$box yMin]}] \
          top [expr {[$box yMax] - [$pin yMax]}]]
        set side left
        foreach {name distance} $distances {
          if {$distance < [dict get $distances $side]} {
            set side $name
          }
        }
        set key [list $side [$layer getName]]
        if {[dict exists $edges $key]} {
          lassign [dict get $edges $key] x1 y1 x2 y2
          dict set edges $key [list [expr {min($x1, [$pin xMin])}] [expr {min($y1, [$pin yMin])}] \
                                  [expr {max($x2, [$pin xMax])}] [expr {max($y2, [$pin yMax])}]]
        } else {
          dict set edges $key [list [$pin xMin] [$pin yMin] [$pin xMax] [$pin yMax]]
        }
      }
    }
  }

  # Block the next routing layer up over each pin column
  dict for {key column} $edges {
    lassign $key side layer_name
    lassign $column x1 y1 x2 y2
    set above [[[$tech findLayer $layer_name] getUpperLayer] getUpperLayer]
    switch $side {
      left {
        set x1 [expr {[$box xMin] - $outside}]
        set x2 [expr {[$box xMin] + $inside}]
      }
      right {
        set x1 [expr {[$box xMax] - $inside}]
        set x2 [expr {[$box xMax] + $outside}]
      }
      bottom {
        set y1 [expr {[$box yMin] - $outside}]
        set y2 [expr {[$box yMin] + $inside}]
      }
      top {
        set y1 [expr {[$box yMax] - $inside}]
        set y2 [expr {[$box yMax] + $outside}]
      }
    }
    odb::dbObstruction_create $block $above $x1 $y1 $x2 $y2
    incr blockages
  }
}

puts "Blocked the routing layer above the pins at $blockages macro pin edges"
