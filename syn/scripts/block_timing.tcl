# Timing of the block joined from its units

source $::env(SCRIPTS_DIR)/util.tcl
source [file join [file dirname [info script]] fanout_buffers.tcl]
source [file join [file dirname [info script]] mapped_netlist.tcl]

# Name the unit boundaries a path crosses, as the net on each side
proc path_crossings { path unit_of } {
  set crossings {}
  set last_owner ""
  set last_pin ""
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set name [string map {"\\" ""} [get_full_name $pin]]
    set slash [string first "/" $name]
    set owner [string range $name 0 [expr {$slash - 1}]]
    if {$slash < 0 || ![dict exists $unit_of $owner]} {
      set owner "top"
    }
    if {$last_owner != "" && $owner != $last_owner} {
      set from_net [string map {"\\" ""} [get_full_name [get_nets -of_objects $last_pin]]]
      set to_net [string map {"\\" ""} [get_full_name [get_nets -of_objects $pin]]]
      lappend crossings "$from_net > $to_net"
    }
    set last_owner $owner
    set last_pin $pin
  }
  return $crossings
}

set netlist $::env(TKY_BLOCK_NETLIST)
set instance_file "[file rootname $netlist].instances.txt"
foreach needed [list $netlist $instance_file] {
  if {![file exists $needed]} {
    error "$needed not found"
  }
}

# Read the joined netlist and count its cells
read_mapped_netlist $netlist
set block [ord::get_db_block]
lassign [count_cells $block] cells flops macros
puts "block $::env(DESIGN_NAME): $cells cells, $flops flops, $macros macros after linking"

buffer_wide_nets $block 16

# Time register-to-register paths with the input delays taken off, because
# each input delay carries tags of its own through its whole cone
unset_input_delay -clock core_clock [all_inputs -no_clocks]
set_false_path -from [get_ports rst_n]
puts "register to register, WC corner:"
report_checks -path_delay max -corner WC -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {fanout cap slew} -digits 1
set paths [find_timing_paths -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "no register-to-register path found"
}
set block_slack [get_property [lindex $paths 0] slack]
puts [format "register-to-register worst setup slack %.1f ps" $block_slack]

# Group the end registers by the unit instance that holds them
set channel [open $instance_file]
set unit_of [dict create]
foreach line [split [read $channel] "\n"] {
  if {[llength $line] == 2} {
    dict set unit_of [lindex $line 0] [lindex $line 1]
  }
}
close $channel
set end_pins [dict create]
foreach pin [all_registers -data_pins] {
  set name [string map {"\\" ""} [get_full_name $pin]]
  set slash [string first "/" $name]
  set owner [string range $name 0 [expr {$slash - 1}]]
  if {![dict exists $unit_of $owner]} {
    set owner $::env(DESIGN_NAME)
  }
  dict lappend end_pins $owner $pin
}

# Report the worst path into each unit instance
set summary {}
foreach owner [lsort [dict keys $end_pins]] {
  set unit [expr {[dict exists $unit_of $owner] ? [dict get $unit_of $owner] : "top"}]
  set paths [find_timing_paths -path_delay max -corner WC -from [all_registers -clock_pins] \
    -to [dict get $end_pins $owner] -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    lappend summary [format "%-28s %-14s %10s" $owner $unit "none"]
    continue
  }
  set path [lindex $paths 0]
  puts "worst register path into $owner ($unit):"
  sta::report_path_end $path
  lappend summary [format "%-28s %-14s %10.1f  %s -> %s" $owner $unit [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
puts "worst register-to-register setup slack per unit instance (ps, WC corner):"
foreach line $summary {
  puts $line
}

# List the worst register paths that cross a unit boundary, one per start
# unit, end unit and boundary nets with the bit indices left out
set seen [dict create]
set listed 0
set paths [find_timing_paths -path_delay max -corner WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 2000 -endpoint_path_count 1 -sort_by_slack]
puts "worst register paths across unit boundaries (ps, WC corner):"
foreach path $paths {
  set crossings [path_crossings $path $unit_of]
  if {[llength $crossings] == 0} {
    continue
  }
  set start [string map {"\\" ""} [get_full_name [get_property $path startpoint]]]
  set end [string map {"\\" ""} [get_full_name [get_property $path endpoint]]]
  set key [regsub -all {\[[0-9]+\]} "[lindex [split $start /] 0] [lindex [split $end /] 0] $crossings" ""]
  if {[dict exists $seen $key]} {
    continue
  }
  dict set seen $key 1
  puts [format "%10.1f  %s -> %s  crossing %s" [get_property $path slack] $start $end [join $crossings ", "]]
  incr listed
  if {$listed == 20} {
    break
  }
}

# Put the block's port budgets back and report the port paths
read_sdc $::env(SDC_FILE)
set_false_path -from [get_ports rst_n]
puts "block ports, WC corner:"
report_checks -path_delay max -corner WC -from [all_inputs -no_clocks] -format end -group_path_count 5 \
  -endpoint_path_count 1
report_checks -path_delay max -corner WC -to [all_outputs] -format end -group_path_count 5 \
  -endpoint_path_count 1
report_worst_slack -max
puts "setup violations: [sta::endpoint_violation_count max]"
puts [format "register-to-register worst setup slack %.1f ps" $block_slack]
