# Slack per corner and unrouted nets

set path $::env(REPORTS_DIR)/6_unit_checks.rpt
set report [open $path w]

# Write the worst setup and hold slack of each corner, after extraction
foreach corner $::env(CORNERS) {
  set setup_ws [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_ws [worst_slack -min -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts $report [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# Write the worst slack of the paths from each clock to the other, which the
# SDC bounds without the clock latencies, and the number of their endpoints
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
foreach corner $::env(CORNERS) {
  foreach from $clocks {
    foreach to $clocks {
      if {$from eq $to} {
        continue
      }
      set ends [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] -path_delay max \
        -corner $corner -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        puts $report "crossing $corner $from $to endpoints 0 slack none"
      } else {
        set worst [get_property [lindex $ends 0] slack]
        puts $report [format "crossing %s %s %s endpoints %d slack %.1f" $corner $from $to [llength $ends] $worst]
      }
      report_checks -path_delay max -corner $corner -from [get_clocks $from] -to [get_clocks $to] \
        -fields {fanout} -format full_clock > $::env(REPORTS_DIR)/6_crossing_${from}_${to}_$corner.rpt
    }
  }
}

# Count the signal nets with two or more pins and no wire
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets unrouted $unrouted"
close $report

# Write the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -fields {fanout} -format full_clock \
    > $::env(REPORTS_DIR)/6_worst_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -fields {fanout} -format full_clock \
    > $::env(REPORTS_DIR)/6_worst_hold_$corner.rpt
}
