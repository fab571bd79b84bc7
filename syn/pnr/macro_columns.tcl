# Macro columns with routing channels

# The register files have every signal pin on their left edge, on M4 at every
# second track. The macros are stacked in pairs of columns from the left of
# the core, back to back with the pins facing out, and a channel of
# MACRO_CHANNEL um runs beside each pin edge for the wires and the cells that
# drive them. Each tile column of a table stays together in one macro column
# where it fits. MACRO_STREET_EVERY and MACRO_STREET, where set, open a street
# of MACRO_STREET um across all columns after every so many macros, because
# over the macros only M5 to M7 are free and M6 alone runs across them.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set channel $::env(MACRO_CHANNEL)
set back_gap 0.54
set stack_gap 0.54

# Read the core and the placement grid
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]
set site [[lindex [$block getRows] 0] getSite]
set site_w [expr {[$site getWidth] / double($dbu)}]
set row_h [expr {[$site getHeight] / double($dbu)}]

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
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
  lappend keyed [list $key $table $name $master]
}
if {[llength $keyed] == 0} {
  error "macro_columns: no macros"
}
set keyed [lsort -dictionary -index 0 $keyed]

# Count the tiles of each tile column
foreach item $keyed {
  dict incr table_size [lindex $item 1]
}

set master [lindex $keyed 0 3]
set macro_w [expr {[$master getWidth] / double($dbu)}]
set macro_h [expr {[$master getHeight] / double($dbu)}]
set pitch_y [expr {ceil(($macro_h + $stack_gap) / $row_h) * $row_h}]
set street_every 0
set street_h 0.0
if {[info exists ::env(MACRO_STREET_EVERY)] && $::env(MACRO_STREET_EVERY) > 0} {
  set street_every $::env(MACRO_STREET_EVERY)
  set street_h [expr {ceil($::env(MACRO_STREET) / $row_h) * $row_h}]
}

# Give the offset of the macro at a place in its column, and a column's height
proc stack_offset {place} {
  set offset [expr {$place * $::pitch_y}]
  if {$::street_every > 0} {
    set offset [expr {$offset + ($place / $::street_every) * $::street_h}]
  }
  return $offset
}

proc stack_height {count} {
  return [expr {[stack_offset [expr {$count - 1}]] + $::macro_h}]
}

set per_column 0
while {[stack_height [expr {$per_column + 1}]] <= $core_uy - $core_ly - $channel} {
  incr per_column
}
if {$per_column < 1} {
  error "macro_columns: core of [expr {$core_uy - $core_ly}] um is lower than one macro"
}

# Fill the columns. A tile column starts a new macro column when it does not
# fit in the rest of the present one but fits in an empty one.
set columns {}
set column {}
set previous {}
foreach item $keyed {
  lassign $item key table name master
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
  lappend column $name
}
lappend columns $column

# Centre the tallest column in the core height
set tallest 0
foreach column $columns {
  set tallest [expr {max($tallest, [llength $column])}]
}
set stack_h [stack_height $tallest]
set base_y [snap [expr {$core_ly + ($core_uy - $core_ly - $stack_h) / 2.0}] $core_ly $row_h]

# Place the columns, the even ones facing left and the odd ones mirrored to face right
set pair_w [expr {2 * $macro_w + $back_gap + $channel}]
set right_edge 0
set index 0
foreach column $columns {
  set pair [expr {$index / 2}]
  set x [expr {$core_lx + $channel / 2.0 + $pair * $pair_w}]
  if {$index % 2} {
    set x [expr {$x + $macro_w + $back_gap}]
    set orient MY
  } else {
    set orient R0
  }
  set x [snap $x $core_lx $site_w]
  set right_edge [expr {max($right_edge, $x + $macro_w)}]
  set place 0
  foreach name $column {
    set y [expr {$base_y + [stack_offset $place]}]
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
    incr place
  }
  incr index
}

if {$right_edge + $channel / 2.0 > $core_ux} {
  error "macro_columns: [llength $columns] columns need [expr {$right_edge + $channel / 2.0 - $core_lx}] um of a core [expr {$core_ux - $core_lx}] um wide"
}
puts [format "macro_columns: %d macros in %d columns of up to %d, %.1f um of %.1f um core width" \
  [llength $keyed] [llength $columns] $per_column [expr {$right_edge - $core_lx}] [expr {$core_ux - $core_lx}]]
