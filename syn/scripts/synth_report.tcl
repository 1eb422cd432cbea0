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

# Report setup at the slow corner
report_worst_slack -max
report_tns -max
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1

# Report hold at the fast corner, before the flow repairs it after clock tree synthesis
report_worst_slack -min
report_checks -path_delay min -corner BC -digits 1

# Report register-to-register setup apart from the port budgets
set reg_clocks [all_registers -clock_pins]
set reg_data [all_registers -data_pins]
puts "register to register:"
report_checks -path_delay max -corner WC -from $reg_clocks -to $reg_data -fields {fanout cap slew} -digits 1
puts "input to output:"
report_checks -path_delay max -corner WC -from [all_inputs -no_clocks] -to [all_outputs] -format end -group_path_count 3 -endpoint_path_count 1
