# Each register file is moved by less than a track so that its pin column
# lies half-way between two tracks of the layer above and its pins lie on the
# tracks of their own layer. A track that passes over a pin lets the router
# drop a via onto it, and the via's pad then comes too close to the macro's
# own supply straps, which start 24 nm inside the pins.

proc macro_pin {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} continue
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
          return [list $iterm $layer]
        }
      }
    }
  }
  return {}
}

# offset of a coordinate from the grid line at or below it, and the pitch
proc grid_offset {lines coordinate} {
  set origin [lindex $lines 0]
  set pitch [expr {[lindex $lines 1] - $origin}]
  return [list [expr {($coordinate - $origin) % $pitch}] $pitch]
}

# shortest move from one offset to another
proc grid_move {offset pitch target} {
  set move [expr {($target - $offset) % $pitch}]
  if {$move > $pitch / 2} {
    set move [expr {$move - $pitch}]
  }
  return $move
}

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set moved 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue
  set found [macro_pin $inst]
  if {$found eq {}} continue
  lassign $found iterm pin_layer
  set above [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  if {$above eq "NULL"} continue

  set box [$iterm getBBox]
  set center_x [expr {([$box xMin] + [$box xMax]) / 2}]
  set center_y [expr {([$box yMin] + [$box yMax]) / 2}]
  set above_grid [$block findTrackGrid $above]
  set pin_grid [$block findTrackGrid $pin_layer]

  # across the pin layer: half-way between tracks above; along it: on its tracks
  if {[$pin_layer getDirection] eq "HORIZONTAL"} {
    lassign [grid_offset [$above_grid getGridX] $center_x] offset pitch
    set dx [grid_move $offset $pitch [expr {$pitch / 2}]]
    lassign [grid_offset [$pin_grid getGridY] $center_y] offset pitch
    set dy [grid_move $offset $pitch 0]
  } else {
    lassign [grid_offset [$above_grid getGridY] $center_y] offset pitch
    set dy [grid_move $offset $pitch [expr {$pitch / 2}]]
    lassign [grid_offset [$pin_grid getGridX] $center_x] offset pitch
    set dx [grid_move $offset $pitch 0]
  }

  if {$dx != 0 || $dy != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    incr moved
  }
}

puts "macro_tracks: $moved of the macros moved onto the track grid"
