# =============================================================================
# constraints.sdc : clock and port timing of mcc_top and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 1876

# Units without registers have no clock port and are timed port to port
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
# Ports
# -----------------------------------------------------------------------------

# Ports face registers of the neighbouring blocks on the same clock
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

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset net is buffered by placement, so i_rst_n gets its delays from
# reset_timing.tcl at the placement stages and is untimed before them.
