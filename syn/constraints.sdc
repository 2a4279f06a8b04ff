# Saltpan-LSU timing constraints, in ps (the time unit of the ASAP7 cell libraries)

set clock_period 2600

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Boundary budget. The reset is left out here because it is unbuffered before
# placement. Before clock-tree synthesis the layout adds the reset, and from
# then on counts every port delay from our own tree's arrival (boundary.tcl).
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports i_rst_n]]

set_input_delay -clock i_clk -max 780 $data_inputs
set_input_delay -clock i_clk -min 50 $data_inputs

# A negative minimum output delay holds outputs for 50 ps past the edge
set_output_delay -clock i_clk -max 780 [all_outputs]
set_output_delay -clock i_clk -min -50 [all_outputs]

# Port loads and input transitions, as from a BUFx4 of the neighbour through a
# short wire into a few gate inputs (6 fF). Inputs get a transition rather
# than a driving cell, which would add its own delay to the budget at our pin.
set_input_transition -max 30 [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_transition -min 15 [delete_from_list [all_inputs] [get_ports i_clk]]
set_load 6 [all_outputs]
