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
# Port budgets
# -----------------------------------------------------------------------------

# A unit's share of a port is the part of the period that the unit itself may
# use there: from the clock to an output, or from an input to its registers.
# The rest of the period is the port's delay outside the unit. On each wire
# between two units of mcc_top the driver's and the receiver's shares leave
# the top's allowance free, for the wire between the units and the few gates
# of mcc_top on it:
#   driver share + receiver share + top_allowance <= 1 (of the period)
# so that output delay max + input delay max >= (1 + top_allowance) period.
# syn/check_budgets.py checks this for every such wire.
set top_allowance 0.05
set default_share 0.475

# The registers of mcc_top itself (the age counter and the command starts)
# drive unit inputs as registered outputs do
set top_register_share 0.25

# Ports with another share, by unit and port (bus ports by name). Both sides
# of each wire are listed: a registered output gives its driver a small share
# and its receivers a large one.
set port_shares {
}

# Earliest change of every port: an input changes no earlier than
# min_change after the edge, and every output holds its value until then
# (set_output_delay -min is the negative of that time). The fastest
# flip-flop of the library reaches an output of 2 fF 36 ps after its clock at
# the fast corner, and the slowest hold time at the fast corner is 9 ps.
set min_change 20

# current_design is a name in the router and an object in synthesis
set unit [current_design]
catch {set unit [get_name $unit]}

proc mcc_port_share {unit name} {
  global port_shares default_share
  regsub {\[[0-9]+\]$} $name {} base
  foreach {share_unit share_port share} $port_shares {
    if {$share_unit eq $unit && $share_port eq $base} {
      return $share
    }
  }
  return $default_share
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set input_groups  [dict create]
set output_groups [dict create]
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {$name ni {i_clk i_rst_n}} {
    dict lappend input_groups [mcc_port_share $unit $name] $port
  }
}
foreach port [all_outputs] {
  dict lappend output_groups [mcc_port_share $unit [get_name $port]] $port
}

set data_inputs {}
dict for {share ports} $input_groups {
  set_input_delay -max [expr {(1.0 - $share) * $clock_period}] \
    -clock core_clock {*}$reference $ports
  set_input_delay -min $min_change -clock core_clock {*}$reference $ports
  lappend data_inputs {*}$ports
}
dict for {share ports} $output_groups {
  set_output_delay -max [expr {(1.0 - $share) * $clock_period}] \
    -clock core_clock {*}$reference $ports
  set_output_delay -min [expr {-$min_change}] -clock core_clock {*}$reference $ports
}

if {[llength $data_inputs] > 0} {
  set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
}
set_load 2.0 [all_outputs]

# Resets are unbuffered before placement, so i_rst_n gets its delays from
# reset_timing.tcl at the placement stages and is untimed before them
