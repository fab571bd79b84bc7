# Macro columns with routing channels

# The RAM macros of ASAP7 have every signal pin on their left edge, on M4.
# The macro placer packed them 0.27 um apart, where detailed routing could not
# reach the pins. This script stacks them in pairs of columns instead, back
# to back with the pins facing out, and leaves a channel beside every pin
# edge for the wires and the cells that drive them. Each tile column of a
# table stays in one macro column where it fits.
#
# MACRO_ARRANGE chooses how the pairs fill the core:
#   pack  pairs from the left of the core, MACRO_CHANNEL um apart, and columns
#         as high as the core allows. MACRO_STREET_EVERY and MACRO_STREET,
#         where set, open a street of MACRO_STREET um across all columns after
#         every so many macros, because only M5 to M7 run over the macros.
#   grid  rows of pairs spread over the whole core, with the number of rows
#         that gives the widest of the narrower channels, at least
#         MACRO_CHANNEL um.
# Macros of one unit must be of one width; a column's pitch is the height of
# the tallest.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set arrange $::env(MACRO_ARRANGE)
set channel [expr {round($::env(MACRO_CHANNEL) * $dbu)}]
set back_gap [expr {round(0.54 * $dbu)}]
set stack_gap [expr {round(0.54 * $dbu)}]

# Core, rows, and the grid: x on 0.432 um (sites and M5 tracks), y on rows and
# on the 0.048 um pitch of M4, so that every signal pin lies on an M4 track
set core [$block getCoreArea]
set core_lx [$core xMin]
set core_ly [$core yMin]
set core_w [expr {[$core xMax] - $core_lx}]
set core_h [expr {[$core yMax] - $core_ly}]
set row_h [[[lindex [$block getRows] 0] getSite] getHeight]
set grid_x [expr {round(0.432 * $dbu)}]
set track_y [expr {round(0.048 * $dbu)}]

# First y at or above a value that is on a row and on an M4 track
proc snap_y {y} {
  set step $::row_h
  set y [expr {$::core_ly + (($y - $::core_ly + $step - 1) / $step) * $step}]
  for {set tries 0} {$y % $::track_y != 0} {incr tries} {
    if {$tries == $::track_y} {
      error "macro_columns: no row from $::core_ly lies on the M4 tracks"
    }
    incr y $step
  }
  return $y
}

proc snap_x {x} {
  return [expr {(($x + $::grid_x - 1) / $::grid_x) * $::grid_x}]
}

# Sort the macros by table, tile column and tile row
set keyed {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  set plain [string map {\\ {}} $name]
  if {[regexp {^(.*)\.g_row\[([0-9]+)\]\.g_col\[([0-9]+)\]\.[^.]+$} $plain -> table row col]} {
    set key [format "%s|%04d|%04d" $table $col $row]
    set table [format "%s|%04d" $table $col]
  } else {
    set table $plain
    set key [format "%s|0000|0000" $plain]
  }
  lappend keyed [list $key $table $inst]
}
set count [llength $keyed]
if {$count == 0} {
  error "macro_columns: no macros"
}
set keyed [lsort -dictionary -index 0 $keyed]

# Count the tiles of each tile column, and take the macros' size
set macro_w {}
set macro_h 0
foreach item $keyed {
  dict incr table_size [lindex $item 1]
  set master [[lindex $item 2] getMaster]
  if {$macro_w eq {}} {
    set macro_w [$master getWidth]
  } elseif {[$master getWidth] != $macro_w} {
    error "macro_columns: [[lindex $item 2] getName] is not as wide as the other macros"
  }
  set macro_h [expr {max($macro_h, [$master getHeight])}]
}
set pair_w [expr {[snap_x [expr {$macro_w + $back_gap}]] + $macro_w}]

# Choose the columns: macros per column, the x of the first pair and the
# step between pairs, and the y offsets within a column
if {$arrange eq "pack"} {
  set pitch_y [expr {(($macro_h + $stack_gap + $row_h - 1) / $row_h) * $row_h}]
  set street_every 0
  set street_h 0
  if {[info exists ::env(MACRO_STREET_EVERY)] && $::env(MACRO_STREET_EVERY) > 0} {
    set street_every $::env(MACRO_STREET_EVERY)
    set street_h [expr {round($::env(MACRO_STREET) * $dbu)}]
  }
  set per_column 0
  while {1} {
    set next [expr {$per_column + 1}]
    set high [expr {$per_column * $pitch_y + $macro_h}]
    if {$street_every > 0} {
      set high [expr {$high + ($per_column / $street_every) * $street_h}]
    }
    if {$high > $core_h - $channel} {
      break
    }
    set per_column $next
  }
  set step_x [expr {$pair_w + $channel}]
  set first_x [expr {$core_lx + $channel / 2}]
} elseif {$arrange eq "grid"} {
  set best {}
  for {set rows 1} {$rows * $macro_h < $core_h} {incr rows} {
    set pairs [expr {($count + 2 * $rows - 1) / (2 * $rows)}]
    set channel_x [expr {($core_w - $pairs * $pair_w) / ($pairs + 1)}]
    set channel_y [expr {($core_h - $rows * $macro_h) / ($rows + 1)}]
    set narrow [expr {min($channel_x, $channel_y)}]
    if {$best eq {} || $narrow > [lindex $best 0]} {
      set best [list $narrow $rows $channel_x $channel_y]
    }
  }
  lassign $best narrow per_column channel_x channel_y
  if {$narrow < $channel} {
    error "macro_columns: channels of [expr {double($narrow) / $dbu}] um, lower the utilization"
  }
  set pitch_y $macro_h
  set street_every 1
  set street_h $channel_y
  set step_x [expr {$pair_w + $channel_x}]
  set first_x [expr {$core_lx + $channel_x}]
} else {
  error "macro_columns: MACRO_ARRANGE is '$arrange', not pack or grid"
}
if {$per_column < 1} {
  error "macro_columns: core of [expr {double($core_h) / $dbu}] um is lower than one macro"
}

proc stack_offset {place} {
  set offset [expr {$place * $::pitch_y}]
  if {$::street_every > 0} {
    set offset [expr {$offset + ($place / $::street_every) * $::street_h}]
  }
  return $offset
}

# Fill the columns. A tile column starts a new macro column when it does not
# fit in the rest of the present one but fits in an empty one.
set columns {}
set column {}
set previous {}
foreach item $keyed {
  lassign $item key table inst
  if {$table ne $previous} {
    set size [dict get $table_size $table]
    set room [expr {$per_column - [llength $column]}]
    if {[llength $column] > 0 && $size > $room && $size <= $per_column} {
      lappend columns $column
      set column {}
    }
    set previous $table
  }
  if {[llength $column] == $per_column} {
    lappend columns $column
    set column {}
  }
  lappend column $inst
}
lappend columns $column

# Centre the tallest column in the core height
set tallest 0
foreach column $columns {
  set tallest [expr {max($tallest, [llength $column])}]
}
set stack_h [expr {[stack_offset [expr {$tallest - 1}]] + $macro_h}]
set base_y [expr {$core_ly + ($core_h - $stack_h) / 2}]

# Place the columns, the even ones facing left and the odd ones mirrored to
# face right, and stop where a macro does not start at its place
set right_edge 0
set index 0
foreach column $columns {
  set x [snap_x [expr {$first_x + ($index / 2) * $step_x}]]
  if {$index % 2} {
    set x [snap_x [expr {$x + $macro_w + $back_gap}]]
    set orient MY
  } else {
    set orient R0
  }
  set right_edge [expr {max($right_edge, $x + $macro_w)}]
  set place 0
  foreach inst $column {
    set y [snap_y [expr {$base_y + [stack_offset $place]}]]
    $inst setOrient $orient
    $inst setLocation $x $y
    $inst setPlacementStatus FIRM
    set box [$inst getBBox]
    if {[$box xMin] != $x || [$box yMin] != $y} {
      error "macro_columns: [$inst getName] placed at [$box xMin] [$box yMin], not $x $y"
    }
    incr place
  }
  incr index
}

if {$right_edge > $core_lx + $core_w} {
  error "macro_columns: [llength $columns] columns need [expr {double($right_edge - $core_lx) / $dbu}] um of a core [expr {double($core_w) / $dbu}] um wide"
}
puts [format "macro_columns: %s, %d macros in %d columns of up to %d, %.1f um of %.1f um core width" \
  $arrange $count [llength $columns] $per_column [expr {double($right_edge - $core_lx) / $dbu}] \
  [expr {double($core_w) / $dbu}]]
