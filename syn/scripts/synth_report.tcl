# Synthesis counts and pre-placement timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set block [ord::get_db_block]
set max_fanout 16
set path_count 20000

# Count cells, flops and macros
set cells 0
set flops 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[string match "DFF*" [$master getName]]} {
    incr flops
  }
}
puts "design $::env(DESIGN_NAME): $cells cells, $flops flops, $macros macros"
report_design_area

# Buffer the wide nets before timing
source [file join [file dirname [info script]] fanout_buffers.tcl]
buffer_wide_nets $block $max_fanout

# Time register-to-register paths first with the input delays taken off.
# Every input port with a delay carries tags of its own through its whole
# cone, which slows the timing update by two orders of magnitude here.
unset_input_delay -clock core_clock [all_inputs -no_clocks]
group_path -name output_ports -to [all_outputs]
puts "register to register:"
report_checks -path_delay max -corner WC -path_group core_clock -fields {fanout cap slew} -digits 1
report_checks -path_delay max -corner WC -path_group core_clock -format end -group_path_count 20 -endpoint_path_count 1

# Name the path groups of the full design by start and end register
set path_groups {
  lq_offer_to_e1   {u_lq[./]*}                            {*u_ld_pipe[./]*}
  sq_csb_search_e1 {*u_ld_pipe[./]*}                      {u_sq[./]g_fwd*u_fwd[./]* u_csb[./]*}
  sq_csb_search_e2 {u_sq[./]g_fwd*u_fwd[./]* u_csb[./]*}  {*u_ld_pipe[./]*}
  viol_s2          {*}                                    {u_lq_viol[./]*}
  viol_s3_to_rpl   {u_lq_viol[./]*}                       {u_rpl[./]*}
  mdp_lookup       {*}                                    {*u_mdp*}
  lap_lookup       {*}                                    {*u_lap*}
  lq_order_search  {*}                                    {*u_lq_order*}
  l1_ctrl_pipe     {u_l1_cache[./]u_ctrl[./]*}            {u_l1_cache[./]u_ctrl[./]*}
}

# Test a pin name against a list of patterns
proc matches_any { name patterns } {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# Print a group's worst path and keep its slack. A later search frees the
# path, so it is printed at once.
proc keep_group_path { group path } {
  puts "path group $group:"
  sta::report_path_end $path
  dict set ::group_slack $group [get_property $path slack]
}

# Take the worst path of each group from the worst paths into every register endpoint
if {$::env(DESIGN_NAME) == "tky_lsu"} {
  sta::set_report_path_format full
  set group_slack [dict create]
  set group_note [dict create]
  set paths [find_timing_paths -path_delay max -corner WC -path_group core_clock \
    -group_path_count $path_count -endpoint_path_count 4 -sort_by_slack]
  puts "classifying [llength $paths] register-to-register paths"
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    foreach {group from_patterns to_patterns} $path_groups {
      if {![dict exists $group_slack $group] && [matches_any $start $from_patterns] &&
        [matches_any $end $to_patterns]} {
        keep_group_path $group $path
      }
    }
  }

  # Search the end registers of each group that the worst paths missed. A
  # group still not found is bounded by the worst path into its end registers.
  set data_pins [all_registers -data_pins]
  foreach {group from_patterns to_patterns} $path_groups {
    if {[dict exists $group_slack $group]} {
      continue
    }
    set end_pins {}
    foreach pin $data_pins {
      if {[matches_any [get_full_name $pin] $to_patterns]} {
        lappend end_pins $pin
      }
    }
    if {[llength $end_pins] == 0} {
      dict set group_note $group "absent"
      continue
    }
    set group_paths [find_timing_paths -path_delay max -corner WC -path_group core_clock -to $end_pins \
      -group_path_count 2000 -endpoint_path_count 8 -sort_by_slack]
    foreach path $group_paths {
      if {[matches_any [get_full_name [get_property $path startpoint]] $from_patterns]} {
        keep_group_path $group $path
        break
      }
    }
    if {![dict exists $group_slack $group] && [llength $group_paths] > 0} {
      dict set group_note $group [format "at least %.1f" [get_property [lindex $group_paths 0] slack]]
    } elseif {![dict exists $group_slack $group]} {
      dict set group_note $group "no path"
    }
  }

  puts "worst register-to-register setup slack per path group (ps, WC corner):"
  foreach {group from_patterns to_patterns} $path_groups {
    if {[dict exists $group_slack $group]} {
      puts [format "%-18s %10.1f" $group [dict get $group_slack $group]]
    } else {
      puts [format "%-18s %10s" $group [dict get $group_note $group]]
    }
  }
}

# Put the port budgets back, leaving reset out until placement buffers its fan-out
read_sdc $::env(RESULTS_DIR)/1_synth.sdc
set_false_path -from [get_ports rst_n]
group_path -name input_ports -from [all_inputs -no_clocks]

# Report setup at the slow corner and hold at the fast corner, before the
# flow repairs hold after clock tree synthesis
report_worst_slack -max
report_tns -max
puts "setup violations: [sta::endpoint_violation_count max]"
report_checks -path_delay max -corner WC -group_path_count 1 -fields {fanout cap slew} -digits 1
report_worst_slack -min

# List the worst port paths
report_checks -path_delay max -corner WC -path_group input_ports -format end -group_path_count 5 -endpoint_path_count 1
report_checks -path_delay max -corner WC -path_group output_ports -format end -group_path_count 5 -endpoint_path_count 1
