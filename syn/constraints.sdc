# Tokay-LSU clock and port constraints

set clk_period 2500
set clock_port [get_ports clk]

create_clock -name core_clock -period $clk_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Find the design being constrained
if {[info exists ::env(DESIGN_NAME)]} {
  set design_name $::env(DESIGN_NAME)
} else {
  set design_name [get_name [current_design]]
}

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# The block's own ports keep the budgets of the interface guide. A unit
# port gets 60% of the cycle on the far side, so that the two units of a
# boundary keep 40% each and the wire 20%.
if {$design_name == "tky_lsu"} {
  set port_delay [expr {0.4 * $clk_period}]
} else {
  set port_delay [expr {0.6 * $clk_period}]
}

# Set the default budgets
set_input_delay -max $port_delay -clock core_clock $data_inputs
set_output_delay -max $port_delay -clock core_clock $data_outputs

# Set minimum delays for hold. A unit input is launched by a partner flop on
# a clock tree like this unit's, so it changes no earlier than the insertion
# delay (150 ps estimated, 75 to 190 ps measured on unit trees) plus 30 ps of
# clock-to-output. Without the insertion delay every input path into a flop
# needs hold buffers that the assembled block does not. The block's own
# inputs keep the 30 ps of the interface guide.
if {$design_name == "tky_lsu"} {
  set clock_insertion 0
} else {
  set clock_insertion 150
}
set_input_delay -min [expr {$clock_insertion + 30}] -clock core_clock $data_inputs
set_output_delay -min -20 -clock core_clock $data_outputs

# Apply the traded budgets of flop-bounded ports
if {$design_name != "tky_lsu"} {
  if {[info exists ::env(TKY_PORT_BUDGETS)]} {
    set budget_file $::env(TKY_PORT_BUDGETS)
  } else {
    set budget_file [file join [file dirname [info script]] port_budgets.csv]
  }
  if {![file exists $budget_file]} {
    error "port budget table $budget_file not found"
  }
  set budget_channel [open $budget_file]
  set budget_rows [split [read $budget_channel] "\n"]
  close $budget_channel

  set pair_total [expr {2 * $port_delay}]
  foreach row [lrange $budget_rows 1 end] {
    if {[string trim $row] == ""} {
      continue
    }
    lassign [split $row ","] out_unit out_port out_delay in_unit in_port in_delay
    if {$out_delay + $in_delay != $pair_total} {
      error "port budget row '$row' does not add up to $pair_total ps"
    }
    if {$out_unit == $design_name} {
      set ports [get_ports -quiet $out_port]
      if {[llength $ports] == 0} {
        error "port budget row names $out_port, which $design_name does not have"
      }
      set_output_delay -max $out_delay -clock core_clock $ports
    }
    if {$in_unit == $design_name} {
      set ports [get_ports -quiet $in_port]
      if {[llength $ports] == 0} {
        error "port budget row names $in_port, which $design_name does not have"
      }
      set_input_delay -max $in_delay -clock core_clock $ports
    }
  }
}
