# Synthesis counts and pre-placement timing

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Count cells, flops and macros
set cells 0
set flops 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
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

# Leave reset out until placement buffers its fan-out
set_false_path -from [get_ports rst_n]

# Buffer high-fanout nets as the floorplan stage would, so that no path is
# timed through an unbuffered net with hundreds of sinks
set max_fanout 16
puts "buffering nets above a fanout of $max_fanout"
set_max_fanout $max_fanout [current_design]
repair_design -pre_placement
set buffered [expr {[llength [[ord::get_db_block] getInsts]] - $cells}]
puts "repair_design added $buffered cells"

# Report setup at the slow corner
report_worst_slack -max
report_tns -max
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1

# Report hold at the fast corner, before the flow repairs it after clock tree synthesis
report_worst_slack -min
report_checks -path_delay min -corner BC -digits 1

# Report register-to-register setup apart from the port budgets
set reg_cells [all_registers -cells]
puts "register to register:"
report_checks -path_delay max -corner WC -from $reg_cells -to $reg_cells -fields {fanout cap slew} -digits 1
report_checks -path_delay max -corner WC -from $reg_cells -to $reg_cells -format end -group_path_count 20 -endpoint_path_count 1

# Collect the registers whose instance path matches one of the patterns
proc unit_registers { patterns } {
  set matched {}
  foreach reg $::reg_cells {
    set name [get_full_name $reg]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend matched $reg
        break
      }
    }
  }
  return $matched
}

# Time each named path group of the full design from its start registers to its end registers
set path_groups {
  lq_offer_to_e1   {u_lq[./]*}                        {*u_ld_pipe[./]*}
  sq_csb_search_e1 {*u_ld_pipe[./]*}                  {u_sq[./]g_fwd*u_fwd[./]* u_csb[./]*}
  sq_csb_search_e2 {u_sq[./]g_fwd*u_fwd[./]* u_csb[./]*} {*u_ld_pipe[./]*}
  viol_s2          {*}                                {u_lq_viol[./]*}
  viol_s3_to_rpl   {u_lq_viol[./]*}                   {u_rpl[./]*}
  mdp_lookup       {*}                                {*u_mdp*}
  lap_lookup       {*}                                {*u_lap*}
  lq_order_search  {*}                                {*u_lq_order*}
  l1_ctrl_pipe     {u_l1_cache[./]u_ctrl[./]*}        {u_l1_cache[./]u_ctrl[./]*}
}
  sq_csb_search_e1 {*u_ld_pipe/*}               {u_sq/g_fwd*u_fwd/* u_csb/*}
  sq_csb_search_e2 {u_sq/g_fwd*u_fwd/* u_csb/*} {*u_ld_pipe/*}
  viol_s2          {*}                          {u_lq_viol/*}
  viol_s3_to_rpl   {u_lq_viol/*}                {u_rpl/*}
  mdp_lookup       {*}                          {*u_mdp*}
  lap_lookup       {*}                          {*u_lap*}
  lq_order_search  {*}                          {*u_lq_order*}
  l1_ctrl_pipe     {u_l1_cache/u_ctrl/*}        {u_l1_cache/u_ctrl/*}
}

if {$::env(DESIGN_NAME) == "tky_lsu"} {
  set summary {}
  foreach {group from_patterns to_patterns} $path_groups {
    set from_regs [unit_registers $from_patterns]
    set to_regs [unit_registers $to_patterns]
    if {[llength $from_regs] == 0 || [llength $to_regs] == 0} {
      puts "path group $group: no registers match, not timed"
      lappend summary [format "%-18s %10s" $group "absent"]
      continue
    }
    puts "path group $group: [llength $from_regs] start and [llength $to_regs] end registers"
    set paths [find_timing_paths -path_delay max -corner WC -from $from_regs -to $to_regs -group_path_count 1]
    if {[llength $paths] == 0} {
      puts "path group $group: no constrained path"
      lappend summary [format "%-18s %10s" $group "no path"]
      continue
    }
    report_checks -path_delay max -corner WC -from $from_regs -to $to_regs -fields {fanout cap slew} -digits 1
    lappend summary [format "%-18s %10.1f" $group [get_property [lindex $paths 0] slack]]
  }

  puts "worst register-to-register setup slack per path group (ps, WC corner):"
  foreach line $summary {
    puts $line
  }
}

puts "input to output:"
report_checks -path_delay max -corner WC -from [all_inputs -no_clocks] -to [all_outputs] -format end -group_path_count 3 -endpoint_path_count 1
