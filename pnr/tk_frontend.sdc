set core_clock_period 2353
set input_delay_max [expr {0.2 * $core_clock_period}]
set input_delay_min 25
set output_delay_max [expr {0.2 * $core_clock_period}]
set output_delay_min 25
set reset_inputs [get_ports rst_ni]

# PORT REFERENCE
# Every port delay counts from the clock's arrival at one register of the
# unit, not from the ideal edge. A neighbour's flops sit on the same balanced
# tree, so once the tree is built they see the clock when this register does,
# at each corner. Timed against the ideal edge, every input would be credited
# with the unit's own insertion delay at setup and charged with it at hold.
# The register is the first by name that clk_i reaches without a gate, so
# both passes of this file pick the same one.
proc reference_clock_pin {} {
  set registers {}
  foreach pin [all_registers -clock_pins] {
    dict set registers [get_full_name $pin] 1
  }
  set candidates {}
  foreach pin [get_pins -of_objects [get_nets -of_objects [get_ports clk_i]]] {
    set name [get_full_name $pin]
    if {[dict exists $registers $name]} {
      lappend candidates $name
    }
  }
  if {[llength $candidates] == 0} {
    error "tk_frontend.sdc: no register is clocked straight from clk_i"
  }
  return [get_pins [lindex [lsort $candidates] 0]]
}

set reference_pin [reference_clock_pin]

# This file is read twice. The flow reads it before the floorplan, when the
# reset net is still one unbuffered net, so only data pins are timed then.
# The clock tree step sources it again (PRE_CTS_TCL in config.mk) after the
# placement has buffered the reset, and the second pass times the reset.
if {[llength [all_clocks]] == 0} {

  # CORE CLOCK
  create_clock -name core_clk -period $core_clock_period [get_ports clk_i]

  # DATA PORTS
  # The minimum delays are for hold at the fast corner.
  set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
  set data_outputs [all_outputs]

  set_input_delay -max $input_delay_max -clock core_clk -reference_pin $reference_pin $data_inputs
  set_input_delay -min $input_delay_min -clock core_clk -reference_pin $reference_pin $data_inputs
  set_output_delay -max $output_delay_max -clock core_clk -reference_pin $reference_pin $data_outputs
  set_output_delay -min $output_delay_min -clock core_clk -reference_pin $reference_pin $data_outputs

  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
  set_load 4 $data_outputs

} else {

  # RESET
  set_input_delay -max $input_delay_max -clock core_clk -reference_pin $reference_pin $reset_inputs
  set_input_delay -min $input_delay_min -clock core_clk -reference_pin $reference_pin $reset_inputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_inputs

}
