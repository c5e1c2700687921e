set core_clock_period 2353
set input_delay_max [expr {0.2 * $core_clock_period}]
set input_delay_min 25
set output_delay_max [expr {0.2 * $core_clock_period}]
set output_delay_min 25
set reset_inputs [get_ports rst_ni]

# This file is read twice. The flow reads it before the floorplan, when the
# reset net is still one unbuffered net, so only data pins are timed then.
# The clock tree step sources it again (PRE_CTS_TCL in config.mk) after the
# placement has buffered the reset, and the second pass times the reset.
if {[llength [all_clocks]] == 0} {

  # CORE CLOCK
  create_clock -name core_clk -period $core_clock_period [get_ports clk_i]

  # DATA PORTS
  # Neighbours launch and capture at flops of the same clock. The minimum
  # delays are for hold at the fast corner.
  set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
  set data_outputs [all_outputs]

  set_input_delay -max $input_delay_max -clock core_clk $data_inputs
  set_input_delay -min $input_delay_min -clock core_clk $data_inputs
  set_output_delay -max $output_delay_max -clock core_clk $data_outputs
  set_output_delay -min $output_delay_min -clock core_clk $data_outputs

  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 4 $data_outputs

} else {

  # RESET
  set_input_delay -max $input_delay_max -clock core_clk $reset_inputs
  set_input_delay -min $input_delay_min -clock core_clk $reset_inputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_inputs

}
