# Layout timing per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time with the extracted wires of the routed block
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  error "$spef_file not found, so the routed block cannot be timed"
}
read_spef $spef_file

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]
puts $report "design $::env(DESIGN_NAME)"

# Write the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      set line "corner $corner $check slack none"
    } else {
      set path [lindex $paths 0]
      set line [format "corner %s %s slack %.1f from %s to %s" $corner $check \
        [get_property $path slack] [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
    puts $line
    puts $report $line
  }
}

# Sum the negative slack of every failing endpoint per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set total 0.0
    set failing 0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    set line [format "corner %s %s tns %.1f endpoints %d" $corner $check $total $failing]
    puts $line
    puts $report $line
  }
}

# Write the worst register-to-register setup path at the slow corner. A unit
# without registers, such as the AGU, has none.
set clock_pins [all_registers -clock_pins]
set data_pins [all_registers -data_pins]
set paths {}
if {[llength $clock_pins] > 0 && [llength $data_pins] > 0} {
  set paths [find_timing_paths -path_delay max -corner WC -from $clock_pins -to $data_pins \
    -group_path_count 1 -sort_by_slack]
}
if {[llength $paths] == 0} {
  set line "register setup slack none"
} else {
  set path [lindex $paths 0]
  set line [format "register setup slack %.1f from %s to %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
puts $line
puts $report $line

# Count the signal nets with two or more pins that carry no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] != "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"
puts $report "unrouted nets $unrouted"

# Count the endpoints that miss at any corner
set setup_misses [sta::endpoint_violation_count max]
set hold_misses [sta::endpoint_violation_count min]
puts $report "violating endpoints setup $setup_misses hold $hold_misses"
puts "violating endpoints: setup $setup_misses, hold $hold_misses"
close $report
puts "wrote $report_file"
