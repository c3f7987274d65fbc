# Flow hook after macro placement: each macro moves by less than half a track so that its
# signal pins sit midway between two tracks of the layer above their own.
#
# The platform's memory macros have 24 nm square pins on M4, with M4 supply straps 24 nm
# inside the pin edge. A via dropped into such a pin from an M5 track comes within 18 nm of a
# strap, under the wide-metal spacing, and the router never cleared these violations (kv_mesh
# kept hundreds of them at every macro whose pins an M5 track crossed). With no track over the
# pins they are reached on M4 from outside the macro.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set moved 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # PIN COLUMN
  # x centres of the signal pins, and the layer they are on
  set centres {}
  set pin_layer ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set pin_layer $layer
      }
    }
    set bbox [$iterm getBBox]
    lappend centres [expr {([$bbox xMin] + [$bbox xMax]) / 2}]
  }
  set columns [lsort -integer -unique $centres]
  if {[llength $columns] != 1 || [$pin_layer getDirection] ne "HORIZONTAL"} {
    puts "macro_pins: [$inst getName] keeps its place, its pins are not in one column on a horizontal layer"
    continue
  }

  # TRACKS ABOVE
  set above [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set grid [$block findTrackGrid $above]
  if {$grid eq "NULL" || [$grid getNumGridPatternsX] != 1} {
    error "macro_pins: [$above getName] has no single track pattern across"
  }
  lassign [$grid getGridPatternX 0] origin count step

  # SHIFT
  # The pin centre goes to the midpoint between the two nearest tracks.
  set centre [lindex $columns 0]
  set offset [expr {($centre - $origin) % $step}]
  set shift [expr {$step / 2 - $offset}]
  if {$shift != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macro_pins: $moved macros moved to put their pins between tracks"
