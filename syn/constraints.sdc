# =============================================================================
# constraints.sdc : clock and port timing of mcc_top units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 1876

# A unit without registers has no clock port and is timed port to port
# against a virtual clock of the same period
set clock_ports {}
foreach port [all_inputs] {
  if {[get_name $port] eq "i_clk"} {
    lappend clock_ports $port
  }
}

if {[llength $clock_ports] > 0} {
  create_clock -name core_clock -period $clock_period $clock_ports
} else {
  create_clock -name core_clock -period $clock_period
}

# -----------------------------------------------------------------------------
# Neighbour clock insertion
# -----------------------------------------------------------------------------

# Each unit is laid out with its own clock tree from its clock port, and the
# chip's clock tree balances the units, so a register of a neighbouring unit
# sees each edge when this unit's registers do. That insertion delay is the
# clock's arrival at a register of this unit (the reference pin below), so
# every port delay counts from it. It is zero while the clock is ideal, and
# follows the propagated clock at each corner from clock tree synthesis on.
# In the last layouts (make pnr) the units' own trees reached their
# register and macro clock pins 66 to 365 ps after the clock port at WC and
# 36 to 222 ps at BC, as the flow's clock latency reports of each unit give
# them (6_clock_latency_WC.rpt and 6_clock_latency_BC.rpt). Fixed figures
# would be wrong for most units at one corner or the other.
proc mcc_reference_pin {} {
  set flops {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      lappend flops [get_full_name $pin]
    }
  }
  if {[llength $flops] == 0} {
    return {}
  }
  return [get_pins [lindex [lsort $flops] 0]]
}

set reference_pin [mcc_reference_pin]
set reference     {}
if {[llength $clock_ports] > 0 && [llength $reference_pin] > 0} {
  set reference [list -reference_pin $reference_pin]
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Budgets after the neighbour's insertion delay. The neighbour's logic takes
# up to a fifth of the period on each side. An input changes no earlier than
# 40 ps after the edge, the fastest flip-flop clock-to-output at BC with its
# wire, and a neighbour's input register needs no hold time beyond 20 ps of
# wire ahead of it.
set input_delay_max  [expr {0.2 * $clock_period}]
set input_delay_min  40
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 20

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ni {i_clk i_rst_n}} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_delay_max  -clock core_clock {*}$reference $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock {*}$reference $data_inputs
set_output_delay -max $output_delay_max -clock core_clock {*}$reference [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Resets are unbuffered before placement, so i_rst_n gets its delays from
# reset_timing.tcl at the placement stages and is untimed before them
