# Reset budget, added once placement has buffered the reset net

set reset_port [get_ports i_rst_n]
set_input_delay -clock i_clk -max 780 $reset_port
set_input_delay -clock i_clk -min 50 $reset_port
