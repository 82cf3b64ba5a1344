# Copy check case

create_clock -name clk -period 12.5 [get_ports i_clk]
set_input_delay -clock clk 5.0 [delete_from_list [all_inputs] [get_ports i_clk]]
set_output_delay -clock clk 5.0 [all_outputs]
