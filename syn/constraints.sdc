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
# a clock tree like this unit's, so it changes no earlier than the shortest
# insertion delay of a unit tree at the BC corner plus 30 ps of
# clock-to-output (32 ps for DFFHQNx1 at BC). The shortest tree, that of
# tky_rpl, reaches its flops 35 to 39 ps after the clock port at BC and 68
# to 74 ps at WC. One minimum delay serves both corners, so it is taken at
# BC, where hold is tightest.
# Hold across a boundary is checked only this way, in the unit that
# captures. The block's own inputs keep the 30 ps of the interface guide.
if {$design_name == "tky_lsu"} {
  set clock_insertion 0
} else {
  set clock_insertion 35
}
set_input_delay -min [expr {$clock_insertion + 30}] -clock core_clock $data_inputs
set_output_delay -min -20 -clock core_clock $data_outputs

# Load every output with one receiver and every input with its wire. A
# receiver stands for the buffer that the flow puts on the far input port
# (BUFx2, 0.58 fF) and 50 um of wire at the flow's 0.173 fF/um.
set wire_load [expr {50 * 0.173}]
set receiver_load [expr {0.58 + $wire_load}]
set_load $wire_load $data_inputs
set_load $receiver_load $data_outputs

# Drive inputs from a partner unit through the buffer that the flow puts on
# the partner's output port, which adds that buffer's delay to the input
# delay. A block input changes at its pin no earlier than the interface guide
# allows, so it gets only the slew of that buffer into one wire (74 ps at
# WC, 26 ps at BC) and no delay.
proc drive_inputs { unit_inputs block_inputs } {
  if {[llength $unit_inputs] > 0} {
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
  }
  if {[llength $block_inputs] > 0} {
    set_input_transition -max 74 $block_inputs
    set_input_transition -min 26 $block_inputs
  }
}

# Read a comma-separated table, skipping its header and blank lines
proc read_table { file_name } {
  if {![file exists $file_name]} {
    error "table $file_name not found"
  }
  set channel [open $file_name]
  set rows [split [read $channel] "\n"]
  close $channel
  set table {}
  foreach row [lrange $rows 1 end] {
    if {[string trim $row] != ""} {
      lappend table $row
    }
  }
  return $table
}

# Find a unit's ports or stop. A name such as rd_set[11:0] selects those bits
# of a bus.
proc unit_ports { design_name port table } {
  if {[regexp {^(\w+)\[(\d+):(\d+)\]$} $port -> bus high low]} {
    set ports {}
    for {set bit $low} {$bit <= $high} {incr bit} {
      set bit_port [get_ports -quiet "$bus\[$bit\]"]
      if {[llength $bit_port] == 0} {
        error "$table names $port, but $design_name has no bit $bit of $bus"
      }
      lappend ports {*}$bit_port
    }
    return $ports
  }
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    error "$table names $port, which $design_name does not have"
  }
  return $ports
}

# Keep one traded delay per port, so that two rows cannot disagree
proc trade_delay { design_name port delay row } {
  if {[info exists ::traded($port)] && $::traded($port) != $delay} {
    error "port budget row '$row' gives $design_name.$port $delay ps, another row $::traded($port) ps"
  }
  set ::traded($port) $delay
}

# Read the clock-to-output delay of a macro's read data from its Liberty, in ps
proc macro_clock_to_output { macro } {
  foreach lib_file $::env(ADDITIONAL_LIBS) {
    if {[file rootname [file tail $lib_file]] == $macro} {
      set channel [open $lib_file]
      set text [read $channel]
      close $channel
      set start [string first "bus(rdata_out)" $text]
      if {$start < 0 || ![regexp {time_unit\s*:\s*"1ns"} $text]} {
        error "$lib_file has no read data bus timed in ns"
      }
      set delays {}
      foreach arc {cell_rise cell_fall} {
        set arc_start [string first $arc $text $start]
        if {$arc_start < 0 ||
          ![regexp -start $arc_start {values\s*\(([^)]*)\)} $text -> values]} {
          error "$lib_file has no $arc table for rdata_out"
        }
        lappend delays {*}[regexp -all -inline {[0-9]+\.?[0-9]*} $values]
      }
      return [expr {1000.0 * [tcl::mathfunc::min {*}$delays]}]
    }
  }
  error "no Liberty file of $macro in ADDITIONAL_LIBS"
}

# Find a table named by the environment or placed beside this file
proc table_file { variable file_name } {
  if {[info exists ::env($variable)]} {
    return $::env($variable)
  }
  return [file join [file dirname [info script]] $file_name]
}

if {$design_name != "tky_lsu"} {
  # Give unit ports wired straight to the block's own ports the block's
  # minimum delay. The partner sits outside the block, so its launch does not
  # follow this unit's clock tree. A port that is the only load of a block
  # input, or the only load of the block output it drives, gets the
  # interface guide's 40%, because the block's pin is placed against the
  # unit. A port shared with other units keeps 60%, which holds the block's
  # 40% and the 20% wire allowance.
  if {![info exists ::env(TKY_EDGE_PORTS)] || ![file exists $::env(TKY_EDGE_PORTS)]} {
    error "TKY_EDGE_PORTS does not name the list of ports wired to the block's own ports"
  }
  set edge_delay [expr {0.4 * $clk_period}]
  set edge_channel [open $::env(TKY_EDGE_PORTS)]
  set edge_ports {}
  foreach line [split [read $edge_channel] "\n"] {
    if {[llength $line] == 3 && [lindex $line 0] == "receivers"} {
      # Load an output with each unit or block port that reads it
      lassign $line - port receivers
      set_load [expr {$receivers * $receiver_load}] [unit_ports $design_name $port $::env(TKY_EDGE_PORTS)]
    } elseif {[llength $line] == 4} {
      lassign $line direction port block_port sharing
      lappend edge_ports $port
      set ports [unit_ports $design_name $port $::env(TKY_EDGE_PORTS)]
      if {$direction == "input"} {
        foreach edge_input $ports {
          set ::block_input([get_full_name $edge_input]) 1
        }
        set_input_delay -min 30 -clock core_clock $ports
        if {$sharing == "alone"} {
          set_input_delay -max $edge_delay -clock core_clock $ports
        }
      } elseif {$sharing == "alone"} {
        set_output_delay -max $edge_delay -clock core_clock $ports
      }
    }
  }
  close $edge_channel

  # Drive the inputs from partner units and from the block's pins
  set unit_inputs {}
  set block_inputs {}
  foreach input $data_inputs {
    if {[info exists ::block_input([get_full_name $input])]} {
      lappend block_inputs $input
    } else {
      lappend unit_inputs $input
    }
  }
  drive_inputs $unit_inputs $block_inputs

  # Raise the minimum delay of ports driven straight from RAM macros to the
  # insertion delay plus the macro's clock-to-output delay
  set macro_file [table_file TKY_MACRO_PORTS macro_ports.csv]
  foreach row [read_table $macro_file] {
    lassign [split $row ","] unit port macro
    if {$unit == $design_name} {
      set delay [expr {$clock_insertion + [macro_clock_to_output $macro]}]
      set_input_delay -min $delay -clock core_clock [unit_ports $design_name $port $macro_file]
    }
  }
}

if {$design_name == "tky_lsu"} {
  drive_inputs {} $data_inputs
}

# Apply the traded budgets of flop-bounded ports. A port wired to the
# block's own ports cannot trade, because its partner budget is the
# interface guide's.
if {$design_name != "tky_lsu"} {
  set budget_file [table_file TKY_PORT_BUDGETS port_budgets.csv]
  set pair_total [expr {2 * $port_delay}]
  foreach row [read_table $budget_file] {
    lassign [split $row ","] out_unit out_port out_delay in_unit in_port in_delay
    if {$out_delay + $in_delay != $pair_total} {
      error "port budget row '$row' does not add up to $pair_total ps"
    }
    if {$out_unit == $design_name} {
      if {[lsearch -exact $edge_ports $out_port] >= 0} {
        error "port budget row '$row' trades $out_port, which is wired to the block's own ports"
      }
      trade_delay $design_name $out_port $out_delay $row
      set_output_delay -max $out_delay -clock core_clock [unit_ports $design_name $out_port $budget_file]
    }
    if {$in_unit == $design_name} {
      if {[lsearch -exact $edge_ports $in_port] >= 0} {
        error "port budget row '$row' trades $in_port, which is wired to the block's own ports"
      }
      trade_delay $design_name $in_port $in_delay $row
      set_input_delay -max $in_delay -clock core_clock [unit_ports $design_name $in_port $budget_file]
    }
  }
}
