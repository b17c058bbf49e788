# Foligno-RX timing constraints

current_design fol_top

# Core clock, 320 MHz in picoseconds
set clock_period 3125
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port budgets as a share of the period
set input_max [expr {$clock_period * 0.25}]
set input_min [expr {$clock_period * 0.02}]
set output_max [expr {$clock_period * 0.25}]
set output_min [expr {$clock_period * 0.0}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
