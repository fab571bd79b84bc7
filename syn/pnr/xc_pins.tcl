# Pin sides of the cross-connect

# Spread the 1,536 selector inputs over the top and bottom edges and the 768
# slot types over the left edge, one stretch a lane. Left to the pin placer
# the selector inputs gathered in 200 um of the bottom edge, and global
# routing could not carry their nets sideways past the macro columns.
set die [[ord::get_db_block] getDieArea]
set die_w [expr {double([$die dx]) / [[ord::get_db_tech] getDbUnitsPerMicron]}]
set die_h [expr {double([$die dy]) / [[ord::get_db_tech] getDbUnitsPerMicron]}]
set stretches 16

foreach {pattern edge} {ca.sel_sf* top ca.sel_sd* bottom cfg.ctype* left} {
  set length [expr {$edge eq {left} ? $die_h : $die_w}]
  set ports {}
  foreach port [get_ports $pattern] {
    set name [get_full_name $port]
    if {![regexp {\[(\d+)\]$} $name -> index]} {
      error "xc_pins: port $name has no index"
    }
    lappend ports [list $index $port]
  }
  set ports [lsort -integer -index 0 $ports]
  set size [expr {([llength $ports] + $stretches - 1) / $stretches}]
  for {set part 0} {$part < $stretches} {incr part} {
    set group {}
    foreach entry [lrange $ports [expr {$part * $size}] [expr {($part + 1) * $size - 1}]] {
      lappend group [lindex $entry 1]
    }
    set begin [expr {$length * $part / $stretches}]
    set end [expr {$length * ($part + 1) / $stretches}]
    set_io_pin_constraint -pin_names $group -region $edge:$begin-$end
  }
}
