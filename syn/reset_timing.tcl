# =============================================================================
# reset_timing.tcl : reset input delays from placement on
# =============================================================================

# Same budget and reference as the data inputs of constraints.sdc: the
# clock's arrival at the first flip-flop by name stands for the insertion
# delay of the unit that drives the reset
set reset_period [get_property [get_clocks core_clock] period]
set reset_port   {}
foreach port [all_inputs] {
  if {[get_name $port] eq "i_rst_n"} {
    lappend reset_port $port
  }
}

set reset_flops {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend reset_flops [get_full_name $pin]
  }
}

# Units without registers have no reset port
if {[llength $reset_port] > 0 && [llength $reset_flops] > 0} {
  set reset_reference [get_pins [lindex [lsort $reset_flops] 0]]
  set_input_delay  -max [expr {0.2 * $reset_period}] -clock core_clock \
    -reference_pin $reset_reference $reset_port
  set_input_delay  -min 40 -clock core_clock -reference_pin $reset_reference $reset_port
  set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $reset_port
}
