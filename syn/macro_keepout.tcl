# The register files' pins sit in one column on one edge, 24 nm from the
# macro's own supply straps of the same layer. A via from the layer above that
# lands on or just beside a pin needs a pad and a minimum-area patch, which
# break the wide-metal spacing to those straps. A routing obstruction on the
# layer above, along the pin edge, makes the router leave each pin on its own
# layer first and climb beyond the band.

# band width outside the macro and over it, and its distance from supply
# wires of the same layer, um
set keepout_outside 0.3
set keepout_inside 0.1
set keepout_supply_gap 0.1

# rectangles that cover a rectangle less another one
proc rect_subtract {rect cut} {
  lassign $rect x0 y0 x1 y1
  lassign $cut cx0 cy0 cx1 cy1
  if {$cx1 <= $x0 || $cx0 >= $x1 || $cy1 <= $y0 || $cy0 >= $y1} {
    return [list $rect]
  }
  set pieces {}
  if {$cx0 > $x0} { lappend pieces [list $x0 $y0 $cx0 $y1] }
  if {$cx1 < $x1} { lappend pieces [list $cx1 $y0 $x1 $y1] }
  set mx0 [expr {max($x0, $cx0)}]
  set mx1 [expr {min($x1, $cx1)}]
  if {$cy0 > $y0} { lappend pieces [list $mx0 $y0 $mx1 $cy0] }
  if {$cy1 < $y1} { lappend pieces [list $mx0 $cy1 $mx1 $y1] }
  return $pieces
}

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set outside [expr {round($keepout_outside * $dbu)}]
set inside [expr {round($keepout_inside * $dbu)}]
set supply_gap [expr {round($keepout_supply_gap * $dbu)}]
set bands 0

# supply wires, which the band leaves out
set supply {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} continue
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {[$box isVia]} continue
      lappend supply [list [$box getTechLayer] [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    }
  }
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue

  # extent and layer of the signal pins
  set layer ""
  set extent {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} continue
    set box [$iterm getBBox]
    if {$extent eq {}} {
      set extent [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
      set mpin [lindex [[$iterm getMTerm] getMPins] 0]
      set layer [[lindex [$mpin getGeometry] 0] getTechLayer]
    } else {
      lassign $extent x0 y0 x1 y1
      set extent [list [expr {min($x0, [$box xMin])}] [expr {min($y0, [$box yMin])}] \
        [expr {max($x1, [$box xMax])}] [expr {max($y1, [$box yMax])}]]
    }
  }
  if {$extent eq {} || $layer eq "NULL"} continue
  set above [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  if {$above eq "NULL"} continue

  # band on the edge that holds the pins
  lassign $extent x0 y0 x1 y1
  set bbox [$inst getBBox]
  if {$x0 == [$bbox xMin]} {
    set band [list [expr {$x0 - $outside}] $y0 [expr {$x0 + $inside}] $y1]
  } elseif {$x1 == [$bbox xMax]} {
    set band [list [expr {$x1 - $inside}] $y0 [expr {$x1 + $outside}] $y1]
  } elseif {$y0 == [$bbox yMin]} {
    set band [list $x0 [expr {$y0 - $outside}] $x1 [expr {$y0 + $inside}]]
  } elseif {$y1 == [$bbox yMax]} {
    set band [list $x0 [expr {$y1 - $inside}] $x1 [expr {$y1 + $outside}]]
  } else {
    continue
  }

  # less the supply wires of that layer, with a gap
  set pieces [list $band]
  foreach wire $supply {
    lassign $wire wire_layer wx0 wy0 wx1 wy1
    if {$wire_layer ne $above} continue
    set cut [list [expr {$wx0 - $supply_gap}] [expr {$wy0 - $supply_gap}] \
      [expr {$wx1 + $supply_gap}] [expr {$wy1 + $supply_gap}]]
    set next {}
    foreach piece $pieces {
      lappend next {*}[rect_subtract $piece $cut]
    }
    set pieces $next
  }
  foreach piece $pieces {
    odb::dbObstruction_create $block $above {*}$piece
  }
  incr bands
}

puts "macro_keepout: $bands pin edges kept free of vias from above"
