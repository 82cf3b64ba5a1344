# Igil-PUF timing constraints, 80 MHz

set clock_period 12.5
create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Port budgets: the SoC takes 40% of the period on each side, and at least 0.2 ns
set io_max [expr {$clock_period * 0.4}]
set io_min 0.2

# Every input but the clock, reset included. Reset is synchronous and is timed as data.
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs

set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The power-switch acknowledges come from other supply domains at any time and
# enter through two-flop synchronizers, so their first flops are not timed.
set_false_path -from [get_ports i_puf_pwr_ack]
set_false_path -from [get_ports i_ro_pwr_ack]
