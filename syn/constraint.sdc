# CORE CLOCK
# 360 MHz, times in picoseconds
set clock_period 2778
create_clock -name core_clock -period $clock_period [get_ports i_clk]

# The clock is ideal until CTS, so the hold margin stands for skew alone. Setup keeps a
# larger margin because it also covers jitter.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# PORT BUDGETS
# The surrounding logic gets 30 % of the cycle on each side of a port. The minimum input
# delay is the clock-to-output of a flop at the fast corner (about 44 ps), because every
# input comes from a flop on the same clock.
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# RESET
# The reset is synchronous, but before placement it drives every control flop with no
# buffer tree, so its delay means nothing yet. It is set false for the synthesis check.
# make pnr sets VAE_TIME_RESET, and the reset is then timed like any input through the
# tree the flow builds.
set_input_delay -max $input_max -clock core_clock [get_ports i_rst_n]
set_input_delay -min $input_min -clock core_clock [get_ports i_rst_n]
if {![info exists ::env(VAE_TIME_RESET)] || $::env(VAE_TIME_RESET) != 1} {
  set_false_path -from [get_ports i_rst_n]
}
