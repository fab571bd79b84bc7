# Pin sides of the wide buses

# PIN_SIDES pairs a port pattern with one edge or several joined by '+'.
# The ports of a pattern are sorted by bit index and cut into PIN_STRETCHES
# stretches, one a lane, shared out in order over its edges, and each stretch
# is kept to its own part of the edge. Left to the pin placer, the selector
# inputs of the cross-connect gathered in 200 um of the bottom edge, and
# global routing could not carry their nets sideways past the macro columns.
# Stretches of several patterns that fall on one part of an edge go into one
# constraint, so that no two constraints claim the same stretch.
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set die [[ord::get_db_block] getDieArea]
set die_w [expr {double([$die dx]) / $dbu}]
set die_h [expr {double([$die dy]) / $dbu}]
set stretches [expr {[info exists ::env(PIN_STRETCHES)] ? $::env(PIN_STRETCHES) : 16}]

if {![info exists ::env(PIN_SIDES)] || [llength $::env(PIN_SIDES)] == 0} {
  error "pin_sides: PIN_SIDES is empty"
}

# Collect the stretches of every edge
set groups [dict create]
set parts [dict create]
foreach {pattern sides} $::env(PIN_SIDES) {
  set edges [split $sides +]
  foreach edge $edges {
    if {$edge ni {top bottom left right}} {
      error "pin_sides: $edge is not an edge"
    }
  }
  if {$stretches % [llength $edges] != 0} {
    error "pin_sides: $stretches stretches do not share out over $sides"
  }
  set per_edge [expr {$stretches / [llength $edges]}]

  set ports {}
  foreach port [get_ports $pattern] {
    set name [get_full_name $port]
    if {![regexp {\[(\d+)\]$} $name -> index]} {
      error "pin_sides: port $name has no index"
    }
    lappend ports [list $index $port]
  }
  if {[llength $ports] == 0} {
    error "pin_sides: no port matches $pattern"
  }
  set ports [lsort -integer -index 0 $ports]
  set size [expr {([llength $ports] + $stretches - 1) / $stretches}]

  for {set part 0} {$part < $stretches} {incr part} {
    set edge [lindex $edges [expr {$part / $per_edge}]]
    if {[dict exists $parts $edge] && [dict get $parts $edge] != $per_edge} {
      error "pin_sides: patterns on $edge cut it into different stretches"
    }
    dict set parts $edge $per_edge
    set key [list $edge [expr {$part % $per_edge}]]
    foreach entry [lrange $ports [expr {$part * $size}] [expr {($part + 1) * $size - 1}]] {
      dict lappend groups $key [lindex $entry 1]
    }
  }
}

# Constrain each stretch to its part of the edge
set count 0
dict for {key group} $groups {
  lassign $key edge place
  set per_edge [dict get $parts $edge]
  set length [expr {$edge in {left right} ? $die_h : $die_w}]
  set begin [expr {$length * $place / $per_edge}]
  set end [expr {$length * ($place + 1) / $per_edge}]
  set_io_pin_constraint -pin_names $group -region $edge:$begin-$end
  incr count [llength $group]
}
puts "pin_sides: $count ports in [dict size $groups] stretches"
