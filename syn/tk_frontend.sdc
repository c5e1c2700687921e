# CORE CLOCK
set core_clock_period 2353
create_clock -name core_clk -period $core_clock_period [get_ports clk_i]

# PORT BUDGETS
# Every neighbour launches and captures at flops of the same clock, and the
# wire to it takes part of the period. The minimum delays are for hold at the
# fast corner.
set input_delay_max [expr {0.2 * $core_clock_period}]
set input_delay_min 25
set output_delay_max [expr {0.2 * $core_clock_period}]
set output_delay_min 25

# Resets are unbuffered until placement, so only data pins are timed here.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock core_clk $data_inputs
set_input_delay -min $input_delay_min -clock core_clk $data_inputs
set_output_delay -max $output_delay_max -clock core_clk $data_outputs
set_output_delay -min $output_delay_min -clock core_clk $data_outputs

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
