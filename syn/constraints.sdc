# Grevillea-SLC timing constraints

set clk_name clk
set clk_port_name i_clk
set clk_period 1739

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty 50 [get_clocks $clk_name]

# Port budgets, in picoseconds against the clock edge
set non_clock_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max 500 -clock $clk_name $non_clock_inputs
set_input_delay -min 50 -clock $clk_name $non_clock_inputs
set_output_delay -max 500 -clock $clk_name [all_outputs]
set_output_delay -min 50 -clock $clk_name [all_outputs]
