# Foligno-RX unit timing constraints

# Core clock, 320 MHz in picoseconds
set clock_period 3125
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# Port budget, the same for every unit
# A unit may spend at most 30 % of the period between a register and an output,
# or between an input and a register. Two units joined at the top then leave
# 40 % of the period for the wires and buffers between them.
set unit_share 0.30
set port_max [expr {$clock_period * (1.0 - $unit_share)}]

# Minimum delays stand for a neighbouring unit on the same clock tree. Its
# launching register may sit on the earliest leaf of that tree, about 120 ps
# at the fast corner in a large unit (118 ps in fol_spill), and a DFFHQNx1
# at the fast corner switches about 35 ps after its clock. Hold is tightest
# at the fast corner, so every input changes no earlier than 155 ps after the
# edge, and every output must hold until then.
#
# Hold repair aims 20 ps above zero (HOLD_SLACK_MARGIN in pnr_config.mk),
# because the flow repairs hold only up to global routing, and a register
# driving an output loses 10 to 17 ps of hold slack once the routed design is
# extracted.
set neighbour_insertion 120
set neighbour_clk_to_q 35
set port_min [expr {$neighbour_insertion + $neighbour_clk_to_q}]

# Apply the budget to every port
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $port_max -clock core_clock $data_inputs
set_input_delay -min $port_min -clock core_clock $data_inputs
set_output_delay -max $port_max -clock core_clock [all_outputs]
set_output_delay -min [expr {-$port_min}] -clock core_clock [all_outputs]

# Paths straight through a unit
# A combinational path from an input to an output (a ready signal, or a compare
# against a configuration field) sits between the output budget of one unit and
# the input budget of the next, so it may take 25 % of the period. The maximum
# delay includes both external delays, which leaves that 25 % inside the unit.
set through_share 0.25
set through_max [expr {2 * $port_max + $clock_period * $through_share}]
set_max_delay $through_max -from $data_inputs -to [all_outputs]

# Drive and load ports like a small buffer of a neighbouring unit
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]
