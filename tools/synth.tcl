# SETTINGS
# Every setting comes from the environment, which tools.mk fills from
# syn/synth.mk.
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

set top [setting SYN_TOP]
set out_dir [setting SYN_DIR]
file mkdir $out_dir

# LIBRARIES
# Standard cells come first, because the first library sets the time unit.
foreach lib [concat [setting SYN_CELL_LIBS] [setting SYN_MACRO_LIBS]] {
  if {![file readable $lib]} {
    error "synth.tcl: cannot read $lib"
  }
  read_liberty $lib
}
set_dont_use [setting SYN_DONT_USE]
set_memory_limit [setting SYN_MEMORY_MAX_BITS]
set_thread_count [setting SYN_THREADS]

# DESIGN
# Registers keep the polarity of the RTL so that the netlist can be proved
# against it register by register.
set_reset_inputs [setting SYN_RESET]
set_design_rules -same_polarity
set_layout_estimate -figures [list derate [setting SYN_PATH_MARGIN]]
set parameters {}
if {[info exists ::env(SYN_PARAMETERS)]} {
  foreach parameter $::env(SYN_PARAMETERS) {
    lappend parameters -parameter $parameter
  }
}
read_rtl -top $top -include [setting SYN_INCLUDE] {*}$parameters {*}[setting SYN_RTL]
read_sdc [setting SYN_SDC]

# The stages folder gives eqcheck the register pairs of every step.
synthesize -effort [setting SYN_EFFORT] -stages $out_dir/stages

# REPORTS
report_results > $out_dir/results.rpt
report_checks -path_count [setting SYN_REPORT_PATHS] -digits 1 > $out_dir/timing.rpt
report_checks -path_count [setting SYN_REPORT_ENDPOINTS] -format end -digits 1 > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
write_netlist $out_dir/$top.v
