# Unit timing before placement

source $::env(SCRIPTS_DIR)/util.tcl
source [file join [file dirname [info script]] fanout_buffers.tcl]
source [file join [file dirname [info script]] mapped_netlist.tcl]

set report_file $::env(TKY_UNIT_REPORT)

# Read the unit's netlist and count its cells
read_mapped_netlist $::env(TKY_UNIT_NETLIST)
set block [ord::get_db_block]
lassign [count_cells $block] cells flops macros
puts "unit $::env(TKY_UNIT): $cells cells, $flops flops, $macros macros"

buffer_wide_nets $block 16

# Describe the worst setup path of a path group, or none
proc worst_path { kind group } {
  set paths [find_timing_paths -path_delay max -corner WC -path_group $group -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "$kind none"
  }
  set path [lindex $paths 0]
  return [format "%s %.1f %s %s" $kind [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set lines [list "unit $::env(TKY_UNIT) module $::env(DESIGN_NAME)" "cells $cells flops $flops macros $macros"]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_false_path -from [get_ports rst_n]

# Time register paths with the input delays taken off, because each input
# delay carries tags of its own through its whole cone. Path groups are used
# instead of -from and -to lists, which are slow over thousands of pins.
unset_input_delay -clock core_clock $inputs
group_path -name output_ports -to $outputs
lappend lines [worst_path register core_clock]
lappend lines [worst_path output output_ports]

# Put the port budgets back for the paths that start at an input
read_sdc $::env(SDC_FILE)
set_false_path -from [get_ports rst_n]
group_path -name input_to_register -from $inputs -to [all_registers -data_pins]
group_path -name input_to_output -from $inputs -to $outputs
lappend lines [worst_path input input_to_register]
lappend lines [worst_path through input_to_output]

# Write the report
set channel [open $report_file w]
foreach line $lines {
  puts $line
  puts $channel $line
}
puts $channel "end"
close $channel
puts "wrote $report_file"
