# Macro columns with routing channels

# Place the macros in rows of column pairs. The two macros of a pair stand
# back to back, the right one mirrored, so that the signal pins of both face
# an open channel. The macro placer left pin edges 0.27 um from the next macro,
# where detailed routing could not reach the pins.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [$core xMin]
set core_ly [$core yMin]
set core_w [expr {[$core xMax] - $core_lx}]
set core_h [expr {[$core yMax] - $core_ly}]

# Sort the macros by name, which keeps the tiles of one RAM together. Macros
# of one width share the slots, which take the height of the tallest.
set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
set macro_w {}
set macro_h 0
foreach entry $macros {
  set master [[lindex $entry 1] getMaster]
  if {$macro_w eq {}} {
    set macro_w [$master getWidth]
  } elseif {[$master getWidth] != $macro_w} {
    error "macro_columns: [lindex $entry 0] is not as wide as the other macros"
  }
  set macro_h [expr {max($macro_h, [$master getHeight])}]
}

# Keep the two macros of a pair 1 um apart
set back_gap [expr {1 * $dbu}]
set pair_w [expr {2 * $macro_w + $back_gap}]

# Choose the number of rows that gives the widest of the narrower channels
set best {}
for {set rows 1} {$rows * $macro_h < $core_h} {incr rows} {
  set pairs [expr {($count + 2 * $rows - 1) / (2 * $rows)}]
  set channel_x [expr {($core_w - $pairs * $pair_w) / ($pairs + 1)}]
  set channel_y [expr {($core_h - $rows * $macro_h) / ($rows + 1)}]
  set narrow [expr {min($channel_x, $channel_y)}]
  if {$best eq {} || $narrow > [lindex $best 0]} {
    set best [list $narrow $rows $pairs $channel_x $channel_y]
  }
}
lassign $best narrow rows pairs channel_x channel_y
if {$narrow < 10 * $dbu} {
  error "macro_columns: channels of [expr {$narrow / $dbu}] um, lower the utilization"
}
puts [format "macro_columns: %d macros in %d rows of %d pairs, channels %.1f um wide and %.1f um high" \
  $count $rows $pairs [expr {double($channel_x) / $dbu}] [expr {double($channel_y) / $dbu}]]

# Snap to 0.432 um in x (sites and M5 tracks) and 0.048 um in y, which puts
# every signal pin on an M4 track
set grid_x [expr {round(0.432 * $dbu)}]
set grid_y [expr {round(0.048 * $dbu)}]

# Fill each pair from the bottom row up, left macro first
set index 0
for {set pair 0} {$pair < $pairs} {incr pair} {
  set pair_x [expr {$core_lx + $channel_x + $pair * ($pair_w + $channel_x)}]
  for {set row 0} {$row < $rows} {incr row} {
    set y [expr {$core_ly + $channel_y + $row * ($macro_h + $channel_y)}]
    set y [expr {($y / $grid_y) * $grid_y}]
    for {set side 0} {$side < 2} {incr side} {
      if {$index >= $count} {
        break
      }
      set inst [lindex $macros $index 1]
      incr index
      if {$side == 0} {
        set x [expr {($pair_x / $grid_x) * $grid_x}]
        $inst setOrient R0
      } else {
        set x [expr {(($pair_x + $macro_w + $back_gap + $grid_x - 1) / $grid_x) * $grid_x}]
        $inst setOrient MY
      }
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM

      # Stop if the mirrored macro does not start at its place
      set box [$inst getBBox]
      if {[$box xMin] != $x || [$box yMin] != $y} {
        error "macro_columns: [$inst getName] placed at [$box xMin] [$box yMin], not $x $y"
      }
    }
  }
}
