# Macro pin columns clear of the tracks above
# The ASAP7 register-file macros have their signal pins in one 24 nm column on
# M4, and the macro's own wide M4 power straps end 24 nm from some of them.
# Where an M5 track crosses that column, or runs just inside it, the router
# lands vias on the pins whose M4 pads break the spacing to those straps. We
# move every macro sideways by at most half an M5 pitch, so that its pin column
# sits midway between two M5 tracks, and keep M5 out of a strip just inside the
# column. A pin is then reached from the M5 track outside the macro or along M4.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set core [$block getCoreArea]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Pin column of the placed macro
  set pin_layer ""
  set xlo ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set mpins [[$iterm getMTerm] getMPins]
    if {[llength $mpins] == 0} {
      continue
    }
    set pin_layer [[lindex [[lindex $mpins 0] getGeometry] 0] getTechLayer]
    set box [$iterm getBBox]
    if {$xlo eq ""} {
      lassign [list [$box xMin] [$box xMax] [$box yMin] [$box yMax]] xlo xhi ylo yhi
    } else {
      set xlo [expr {min($xlo, [$box xMin])}]
      set xhi [expr {max($xhi, [$box xMax])}]
      set ylo [expr {min($ylo, [$box yMin])}]
      set yhi [expr {max($yhi, [$box yMax])}]
    }
  }
  if {$pin_layer eq "" || [$pin_layer getDirection] ne "HORIZONTAL" || ($xhi - $xlo) > ($yhi - $ylo)} {
    puts "macro_pin_tracks: [$inst getName] left in place, pins not in one column"
    continue
  }

  # Vertical tracks of the routing layer above the pins
  set upper [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set tracks [$block findTrackGrid $upper]
  set grid [$tracks getGridX]
  set origin [lindex $grid 0]
  set pitch [expr {[lindex $grid 1] - $origin}]

  # Shift that puts the column centre halfway between two tracks
  set centre [expr {($xlo + $xhi) / 2}]
  set shift [expr {($origin + $pitch / 2 - $centre) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  set bbox [$inst getBBox]
  if {[$bbox xMin] + $shift < [$core xMin]} {
    set shift [expr {$shift + $pitch}]
  } elseif {[$bbox xMax] + $shift > [$core xMax]} {
    set shift [expr {$shift - $pitch}]
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_pin_tracks: [$inst getName] moved by $shift in x"

  # Upper layer kept out beside the column
  set bbox [$inst getBBox]
  set gap [expr {$pitch / 2}]
  set depth [expr {6 * $pitch}]
  if {$xlo + $shift - [$bbox xMin] < [$bbox xMax] - $xhi - $shift} {
    set strip_lo [expr {$xhi + $shift + $gap}]
    set strip_hi [expr {$xhi + $shift + $gap + $depth}]
  } else {
    set strip_lo [expr {$xlo + $shift - $gap - $depth}]
    set strip_hi [expr {$xlo + $shift - $gap}]
  }
  odb::dbObstruction_create $block $upper $strip_lo [$bbox yMin] $strip_hi [$bbox yMax]
}
