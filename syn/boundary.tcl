# Port budget against the clock tree, added before clock-tree synthesis

# The registers beyond the ports sit on a clock tree like ours, so the port
# delays are taken from a virtual clock whose source latency stands for that
# tree. Without it every input path would be launched at the bare clock edge
# and captured 400 to 650 ps later, a hold failure on nearly every input and
# synchronous reset. The 300 ps is an assumption, below the shortest insertion
# delay of our own tree at WC; the budget itself is that of constraints.sdc.
#
# The same 300 ps also stands at BC, which is the wrong model there. A tree
# like ours is about 40% faster at BC (ours reached its registers at about 280
# to 300 ps at BC and 450 to 520 ps at WC after clock-tree synthesis), so the
# virtual clock's edge at BC comes some 100 ps later than such a tree's would.
# That makes output hold at BC pessimistic and input hold optimistic by about
# as much. We keep the one figure, because the port budget gives none per
# corner, and report the hold results against it.
set port_latency 300
create_clock -name i_clk_ports -period [get_property [get_clocks i_clk] period]
set_clock_latency -source $port_latency [get_clocks i_clk_ports]

# The reset joins the inputs here, once placement has buffered it
set inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk_ports -max 780 $inputs
set_input_delay -clock i_clk_ports -min 50 $inputs
set_output_delay -clock i_clk_ports -max 780 [all_outputs]
set_output_delay -clock i_clk_ports -min -50 [all_outputs]
