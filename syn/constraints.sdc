# Timing constraints of the detector (ASAP7 libraries count in picoseconds)
set clock_port clk_i
set reset_port rst_ni
set clock_period 1667

# Port budgets as shares of the period
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

create_clock -name clk_i -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# The reset pin only reaches the asynchronous inputs of the reset synchronizer,
# whose release is retimed to the clock inside, so no path from the pin is timed.
set_false_path -from [get_ports $reset_port]
