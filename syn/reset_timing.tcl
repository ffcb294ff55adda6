# =============================================================================
# reset_timing.tcl : reset input delays from placement on
# =============================================================================

# Same budget as the data inputs of constraints.sdc
set reset_period [get_property [get_clocks core_clock] period]
set reset_port   {}
foreach port [all_inputs] {
  if {[get_name $port] eq "i_rst_n"} {
    lappend reset_port $port
  }
}

# Units without registers have no reset port
if {[llength $reset_port] > 0} {
  set_input_delay  -max [expr {0.2 * $reset_period}] -clock core_clock $reset_port
  set_input_delay  -min 40 -clock core_clock $reset_port
  set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $reset_port
}
