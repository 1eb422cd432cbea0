# Tokay-LSU clock and port constraints

set clock_period 2500
set clock_port [get_ports clk]

create_clock -name core_clock -period $clock_period $clock_port
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

set data_inputs [all_inputs -no_clocks]

# Inputs arrive from neighbouring units 40% into the cycle
set_input_delay -max [expr {0.4 * $clock_period}] -clock core_clock $data_inputs
set_input_delay -min 30 -clock core_clock $data_inputs

# Receiving units need 40% of the cycle and 20 ps of hold
set_output_delay -max [expr {0.4 * $clock_period}] -clock core_clock [all_outputs]
set_output_delay -min -20 -clock core_clock [all_outputs]
