# MACROS AND CORE
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_width [ord::dbu_to_microns [$core dx]]
set core_height [ord::dbu_to_microns [$core dy]]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]
if {[llength $macros] == 0} {
  return
}

set master [[$block findInst [lindex $macros 0]] getMaster]
set width [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]

# PIN EDGE
# The register file has every signal pin on one long edge. The orientation
# that turns that edge to the left is kept for the left macro of a pair.
set pin_x 0.0
set pin_count 0
foreach mterm [$master getMTerms] {
  if {[$mterm getSigType] != "SIGNAL"} {
    continue
  }
  foreach mpin [$mterm getMPins] {
    foreach box [$mpin getGeometry] {
      set pin_x [expr {$pin_x + [$box xMin] + [$box xMax]}]
      incr pin_count 2
    }
  }
}
set pins_left [expr {$pin_x / $pin_count < [$master getWidth] / 2}]
if {$pins_left} {
  set left_orient R0
  set right_orient MY
} else {
  set left_orient MY
  set right_orient R0
}

# The macro blocks M4 only from a little inside its pin edge, and its own
# supply stripes reach into that strip.
set pin_layer [[lindex [[lindex [$master getMTerms] 0] getMPins] 0] getGeometry]
set pin_layer [[lindex $pin_layer 0] getTechLayer]
set strip [$master getWidth]
foreach box [$master getObstructions] {
  if {[$box getTechLayer] != $pin_layer} {
    continue
  }
  if {$pins_left} {
    set strip [expr {min($strip, [$box xMin])}]
  } else {
    set strip [expr {min($strip, [$master getWidth] - [$box xMax])}]
  }
}

# GRID OF PAIRS
# Macros stand back to back in pairs, so every pin edge faces a channel of
# open core. The grid is the one whose narrowest channel is widest, counting
# a horizontal channel twice because the pins face the vertical ones.
set grid 0.048
set pair_gap 0.056
set pair_width [expr {2 * $width + $pair_gap}]
set pairs [expr {([llength $macros] + 1) / 2}]
set best_score -1.0
for {set rows 1} {$rows <= $pairs} {incr rows} {
  set columns [expr {($pairs + $rows - 1) / $rows}]
  set x_space [expr {($core_width - $columns * $pair_width) / ($columns + 1)}]
  set y_space [expr {($core_height - $rows * $height) / ($rows + 1)}]
  set score [expr {min($x_space, 2 * $y_space)}]
  if {$score > $best_score} {
    set best_score $score
    set best [list $rows $columns $x_space $y_space]
  }
}
lassign $best rows columns x_space y_space
if {$x_space < 0 || $y_space < 0} {
  error "the core is too small for [llength $macros] macros"
}
puts "macro grid: $rows rows of $columns pairs, channels $x_space um wide and $y_space um high"

# PLACEMENT
# The bottom edge of each macro sits on a multiple of 2.16 um, where both
# the cell rows and the M4 tracks through the pins line up. The pair gap
# puts the pins of both macros of a pair on M5 tracks.
set row_grid 2.16
set index 0
foreach name $macros {
  set pair [expr {$index / 2}]
  set row [expr {$pair / $columns}]
  set column [expr {$pair % $columns}]
  set x [expr {$core_x + $x_space + $column * ($pair_width + $x_space)}]
  set x [expr {round($x / $grid) * $grid}]
  set y [expr {$core_y + $y_space + $row * ($height + $y_space)}]
  set y [expr {round($y / $row_grid) * $row_grid}]
  if {$index % 2 == 0} {
    set orient $left_orient
  } else {
    set orient $right_orient
    set x [expr {$x + $width + $pair_gap}]
  }
  place_macro -macro_name $name -location [list $x $y] -orientation $orient
  incr index
}

# PIN ACCESS
# The router reaches a pin through a via on the pin or in the strip behind
# it, and the via's M4 enclosure then lands within spacing of the macro's
# supply stripes. The cut layer above the pins is blocked over the strip,
# so that each pin is reached along M4 from the channel instead.
set tech [ord::get_db_tech]
set cut_layer [[$pin_layer getUpperLayer] getName]
foreach name $macros {
  set box [[$block findInst $name] getBBox]
  set orient [[$block findInst $name] getOrient]
  if {$orient == $left_orient} {
    set x1 [$box xMin]
    set x2 [expr {[$box xMin] + $strip}]
  } else {
    set x1 [expr {[$box xMax] - $strip}]
    set x2 [$box xMax]
  }
  odb::dbObstruction_create $block [$tech findLayer $cut_layer] $x1 [$box yMin] $x2 [$box yMax]
}
