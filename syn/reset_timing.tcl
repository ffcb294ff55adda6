# =============================================================================
# reset_timing.tcl : reset input delays from placement on
# =============================================================================

# The reference of the data inputs of constraints.sdc: the clock's arrival at
# the first flip-flop by name stands for the insertion delay of the unit that
# drives the reset. The reset comes from a register outside the block, its
# reset synchronizer, so a unit takes the share of the receiver of a
# registered output (1 - top_allowance - top_register_share of
# constraints.sdc) and its earliest change (min_change). The flow's later
# stages read the constraints as written out, without the variables of
# constraints.sdc, so the figures are repeated here.
set reset_share      0.70
set reset_min_change 20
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
  set_input_delay  -max [expr {(1.0 - $reset_share) * $reset_period}] -clock core_clock \
    -reference_pin $reset_reference $reset_port
  set_input_delay  -min $reset_min_change -clock core_clock \
    -reference_pin $reset_reference $reset_port
  set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $reset_port
}
