# Layout constraints of one unit

set period $::env(PNR_CLOCK_PERIOD)
set in_max $::env(PNR_INPUT_MAX)
set in_min $::env(PNR_INPUT_MIN)
set out_max $::env(PNR_OUTPUT_MAX)
set out_min $::env(PNR_OUTPUT_MIN)

proc setting {name} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return {}
}

# Measure the port delays from the clock pin of one register of the clock.
# The register of the neighbouring unit at the other end of a port hangs on a
# clock tree like this one, so after clock tree synthesis a delay from the
# ideal edge would ask hold repair to fill every input path with the whole
# insertion delay and would take it from every output path.
proc reference_pin {name} {
  foreach pin [all_registers -clock $name -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      return [list -reference_pin $pin]
    }
  }
  error "clock $name clocks no flop"
}

# Create the clocks from name and port pairs
set clocks {}
foreach {name port} $::env(PNR_CLOCKS) {
  create_clock -name $name -period $period [get_ports $port]
  lappend clocks $name
}

# Read the shared budgets, pairs of a port pattern and a fraction of the
# period that replaces the maximum delay of the ports it matches. A pattern
# that matches no port stops the run, because a renamed port would otherwise
# fall back to the quarter period.
set shared {}
foreach {pattern fraction} [setting PNR_SHARED_BUDGETS] {
  if {![regexp {^([0-9]+)/([0-9]+)$} $fraction -> numerator denominator]} {
    error "shared budget of $pattern: $fraction is not a fraction"
  }
  set ports [get_ports -quiet $pattern]
  if {[llength $ports] == 0} {
    error "shared budget: $pattern matches no port"
  }
  set max [expr {int(ceil(double($period) * $numerator / $denominator))}]
  foreach port $ports {
    dict set shared [get_full_name $port] [list $max 0]
  }
}

# Give each port its budget. A unit with one clock times every port on it,
# and a unit with two lists the ports of each.
set timed {}
foreach name $clocks {
  if {[llength $clocks] == 1} {
    set inputs [all_inputs -no_clocks]
    set outputs [all_outputs]
  } else {
    set inputs [get_ports [setting PNR_INPUTS_$name]]
    set outputs [get_ports [setting PNR_OUTPUTS_$name]]
  }
  set ref [reference_pin $name]
  set_input_delay -max $in_max -clock $name {*}$ref $inputs
  set_input_delay -min $in_min -clock $name {*}$ref $inputs
  set_output_delay -max $out_max -clock $name {*}$ref $outputs
  set_output_delay -min $out_min -clock $name {*}$ref $outputs
  foreach port [concat $inputs $outputs] {
    dict set timed [get_full_name $port] 1
  }

  # Replace the maximum delay of the ports with a shared budget
  foreach port [concat $inputs $outputs] {
    set port_name [get_full_name $port]
    if {![dict exists $shared $port_name]} {
      continue
    }
    set max [lindex [dict get $shared $port_name] 0]
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max $max -clock $name {*}$ref $port
    } else {
      set_output_delay -max $max -clock $name {*}$ref $port
    }
    dict set shared $port_name [list $max 1]
  }
}

# Time the straps in both clocks
set both [setting PNR_BOTH_CLOCK_INPUTS]
if {$both ne {}} {
  set add {}
  foreach name $clocks {
    set ref [reference_pin $name]
    set_input_delay -max $in_max -clock $name {*}$ref {*}$add [get_ports $both]
    set_input_delay -min $in_min -clock $name {*}$ref {*}$add [get_ports $both]
    set add -add_delay
  }
  foreach port [get_ports $both] {
    dict set timed [get_full_name $port] 1
  }
}

# Stop on a shared port that no clock times
dict for {port_name budget} $shared {
  if {![lindex $budget 1]} {
    error "shared budget: port $port_name is on no clock"
  }
}

# Stop on a port that no list names, so that none goes untimed
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  if {![dict exists $timed [get_full_name $port]]} {
    error "port [get_full_name $port] has no delay"
  }
}

# Bound the paths between the clocks instead of cutting them. Every bit that
# enters the first flop of a two-flop synchronizer (u_*_sync) arrives within
# half a destination period, without the clock latencies. The bits of a Gray
# pointer then arrive less than half a period apart, and the other half is
# left for the skew of the clock trees, which the bound leaves out, so the
# synchronizer never samples two changing bits of one pointer.
set gray_max [expr {0.5 * $period}]

# Every other path between the clocks, a FIFO word or a bridge word, arrives
# within one destination period. The word is launched on the edge of its
# pointer or flag and is taken at least two destination periods after the
# synchronizer first samples that flag, so a period is left for skew.
set word_max $period

proc synchronizer_inputs {clock} {
  set cells {}
  foreach cell [all_registers -clock $clock -cells] {
    if {[string match *_sync.meta* [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  return $cells
}

if {[llength $clocks] > 1} {
  foreach to $clocks {
    set synchronizers [synchronizer_inputs $to]
    foreach from $clocks {
      if {$from eq $to} {
        continue
      }
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $word_max
      if {[llength $synchronizers] > 0} {
        set_max_delay -ignore_clock_latency -from [get_clocks $from] -to $synchronizers $gray_max
      }

      # Time no hold between the clocks. They are plesiochronous, so their
      # edges meet at every phase. A bit that changes while it is sampled is
      # resolved by its synchronizer, and every word is held from before its
      # flag is raised until after it is taken.
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# Cut the paths from the one-second strobe, which is asynchronous and enters
# through a two-flop synchronizer
set async [setting PNR_ASYNC_INPUTS]
if {$async ne {}} {
  set_false_path -from [get_ports $async]
}
