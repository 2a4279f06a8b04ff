# Port budget against the clock tree, added before clock-tree synthesis

# The registers beyond the ports sit on a clock tree like ours, so the port
# delays are taken from a virtual clock whose source latency stands for that
# tree. Without it every input path would be launched at the bare clock edge
# and captured 400 to 650 ps later, a hold failure on nearly every input and
# synchronous reset. The 300 ps is an assumption, below the shortest insertion
# delay of our own tree at WC; the budget itself is that of constraints.sdc.
set port_latency 300
create_clock -name i_clk_ports -period [get_property [get_clocks i_clk] period]
set_clock_latency -source $port_latency [get_clocks i_clk_ports]

# The reset joins the inputs here, once placement has buffered it
set inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk_ports -max 780 $inputs
set_input_delay -clock i_clk_ports -min 50 $inputs
set_output_delay -clock i_clk_ports -max 780 [all_outputs]
set_output_delay -clock i_clk_ports -min -50 [all_outputs]
