# Flow hook after macro placement. A macro whose pin edge faces the core edge is mirrored so that
# its pins face inward, and each macro then moves by at most 72 nm so that its signal
# pins sit midway between two tracks of the layer above their own and clear of the layer below.
#
# Between a pin edge and the core edge the halo leaves a channel that is closed at the die side,
# so every wire to those pins comes round the macro. kv_mesh had one macro of the ring placed
# that way, 10 um from the left core edge, and the router left shorts to the macro's straps at
# two of its pins. Facing another macro or the cells, a pin edge has at least two halos.
#
# The platform's memory macros have 24 nm square pins on M4, with M4 supply straps 24 nm
# inside the pin edge. A via dropped into such a pin from an M5 track comes within 18 nm of a
# strap, under the wide-metal spacing, and the router never cleared these violations (kv_mesh
# kept hundreds of them at every macro whose pins an M5 track crossed). With no track over the
# pins they are reached on M4 from outside the macro.
#
# M3 tracks have another pitch, so a pin midway between M5 tracks can still have an M3 track
# 3 nm from its centre. kv_mesh had one column of ring macros placed that way, and the router
# left violations at their pins in runs with two seeds: M4 wires ran on past the pin, over or
# beside the supply straps, into the 76 nm that fakeregfile_128x64 leaves before its M4
# obstruction.
# The ring macros whose pins were 9 nm or 15 nm from the nearest M3 track routed clean. Of
# the places midway between M5 tracks, each macro therefore takes the one whose pins are
# farthest from an M3 track, which is never more than 72 nm from where the placer set it.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]
set edge_reach [expr {round(2 * [lindex $::env(MACRO_PLACE_HALO) 0] * [$block getDefUnits])}]
set mirror_of [dict create R0 MY MY R0 MX R180 R180 MX]
set moved 0
set mirrored 0
set gaps [dict create]

# origin and step of the single track pattern across a vertical layer
proc track_pattern {block layer} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL" || [$grid getNumGridPatternsX] != 1} {
    error "macro_pins: [$layer getName] has no single track pattern across"
  }
  lassign [$grid getGridPatternX 0] origin count step
  return [list $origin $step]
}

proc gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}

# x centres of the signal pins of a placed macro, and the layer they are on
proc pin_column {inst} {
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
  return [list [lsort -integer -unique $centres] $pin_layer]
}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # PIN COLUMN
  lassign [pin_column $inst] columns pin_layer
  if {[llength $columns] != 1 || [$pin_layer getDirection] ne "HORIZONTAL"} {
    puts "macro_pins: [$inst getName] keeps its place, its pins are not in one column on a horizontal layer"
    continue
  }

  # PIN SIDE
  # The macro is mirrored about its vertical axis in its own footprint. A new orientation keeps
  # the origin, and the location is the lower left corner of the footprint.
  lassign [$inst getLocation] x y
  set bbox [$inst getBBox]
  if {[lindex $columns 0] < ([$bbox xMin] + [$bbox xMax]) / 2} {
    set channel [expr {[$bbox xMin] - [$core xMin]}]
  } else {
    set channel [expr {[$core xMax] - [$bbox xMax]}]
  }
  set orient [$inst getOrient]
  if {$channel < $edge_reach && [dict exists $mirror_of $orient]} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setOrient [dict get $mirror_of $orient]
    $inst setLocation $x $y
    $inst setPlacementStatus $status
    puts "macro_pins: [$inst getName] mirrored from $orient, its pins faced the core edge across [expr {$channel / double([$block getDefUnits])}] um"
    incr mirrored
    lassign [pin_column $inst] columns pin_layer
  }

  # TRACKS ABOVE AND BELOW
  set level [$pin_layer getRoutingLevel]
  lassign [track_pattern $block [$tech findRoutingLayer [expr {$level + 1}]]] origin step
  lassign [track_pattern $block [$tech findRoutingLayer [expr {$level - 1}]]] below_origin below_step

  # SHIFT
  # The pin centre goes midway between two tracks above, at the place within one period of
  # both patterns that keeps it farthest from a track below. Ties go to the smaller move.
  set centre [lindex $columns 0]
  set half_shift [expr {$step / 2 - ($centre - $origin) % $step}]
  set period [expr {$step * $below_step / [gcd $step $below_step]}]
  set shift ""
  set best_gap -1
  for {set k [expr {-$period / $step}]} {$k <= $period / $step} {incr k} {
    set candidate [expr {$half_shift + $k * $step}]
    if {abs($candidate) > $period / 2} {
      continue
    }
    set offset [expr {($centre + $candidate - $below_origin) % $below_step}]
    set gap [expr {min($offset, $below_step - $offset)}]
    if {$gap > $best_gap || ($gap == $best_gap && abs($candidate) < abs($shift))} {
      set best_gap $gap
      set shift $candidate
    }
  }
  if {$shift != 0} {
    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }
  dict incr gaps [expr {$best_gap / double([$block getDefUnits])}]
}
puts "macro_pins: $mirrored macros mirrored to turn their pins from the core edge"
puts "macro_pins: $moved macros moved to put their pins between tracks"
dict for {gap count} $gaps {
  puts "macro_pins: $count macros with their pins $gap um from the nearest track below"
}
