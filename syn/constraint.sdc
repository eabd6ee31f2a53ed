# 360 MHz core clock, times in picoseconds
set clock_period 2778
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# The reset tree is built after placement, so the unbuffered reset is not timed before it.
set_input_delay -max $input_max -clock core_clock [get_ports i_rst_n]
set_input_delay -min $input_min -clock core_clock [get_ports i_rst_n]
set_false_path -from [get_ports i_rst_n]
