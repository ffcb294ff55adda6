# =============================================================================
# assembled_timing.tcl : the routed units of mcc_top timed together
# =============================================================================

# One corner per run. The caller gives, in the environment:
#   ASSEMBLED_CORNER  name of the corner (WC or BC)
#   ASSEMBLED_LIBS    Liberty files of that corner, cells first, RAM macros last
#   ASSEMBLED_TOP     Verilog of module mcc_top alone, from the layout build
#   ASSEMBLED_UNITS   unit modules, each laid out whole
#   ASSEMBLED_PNR     folder of the unit layouts, <unit>/results/asap7/mcc/<unit>
#   ASSEMBLED_OUT     folder for the reports
# It writes assembled_<corner>.rpt, parsable lines for each unit, for the wires
# and for the corner, and assembled_<corner>_paths.rpt with the worst paths.
#
# Model:
# - Each unit is its routed netlist (6_final.v) with its extracted wires
#   (6_final.spef, read under the unit's instance).
# - The wires of mcc_top between the units are not laid out. Each is an ideal
#   wire here: a net of mcc_top joins the unit pins, ports and cells that it
#   connects through resistors of a milliohm, without capacitance, so that the
#   driver in one unit sees the wire and pins of the receiving units. The cells
#   of mcc_top itself (its age counter and command starts) are timed with their
#   pin loads alone. The allowance of a twentieth of the period that the port
#   budgets keep between units (constraints.sdc) is for these wires and cells.
# - The chip's clock tree is not built. It is taken to balance the units as the
#   port budgets assume: the reference register of every unit (the one that
#   its port delays count from, as its layout's constraints name it) sees each
#   edge at the same time. Each unit's clock port gets a delay that makes its
#   own routed tree reach the reference register at the latest such arrival of
#   all units, and the registers of mcc_top get that arrival too. The delay
#   takes the place of the wire from the block's clock port to the unit's
#   first clock buffer, and is measured per corner in this run.
# - The block's ports keep the constraints of mcc_top's ports in
#   constraints.sdc and reset_timing.tcl, counted from that same arrival.

set script_dir [file dirname [file normalize [info script]]]

proc env_value {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts "assembled timing: $name is not set"
    exit 1
  }
  return $::env($name)
}

proc require_file {path} {
  if {![file isfile $path] || [file size $path] == 0} {
    puts "assembled timing: $path is missing or empty"
    exit 1
  }
  return $path
}

proc names {objects} {
  set result {}
  foreach object $objects {
    lappend result [get_full_name $object]
  }
  return $result
}

set corner    [env_value ASSEMBLED_CORNER]
set libs      [env_value ASSEMBLED_LIBS]
set top_file  [require_file [env_value ASSEMBLED_TOP]]
set units     [env_value ASSEMBLED_UNITS]
set pnr_dir   [env_value ASSEMBLED_PNR]
set out_dir   [env_value ASSEMBLED_OUT]
file mkdir $out_dir

set start [clock seconds]

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

foreach lib $libs {
  read_liberty [require_file $lib]
}

set unit_files [dict create]
foreach unit $units {
  set results [file join $pnr_dir $unit results asap7 mcc $unit]
  dict set unit_files $unit [dict create \
    verilog [require_file [file join $results 6_final.v]] \
    spef    [require_file [file join $results 6_final.spef]] \
    sdc     [require_file [file join $results 6_final.sdc]]]
}

read_verilog $top_file
foreach unit $units {
  read_verilog [dict get $unit_files $unit verilog]
}
link_design mcc_top

# Each unit is one instance of mcc_top, and every module of mcc_top is a unit
set unit_inst [dict create]
set top_cells {}
foreach inst [get_cells *] {
  set ref [get_property $inst ref_name]
  if {[get_property $inst is_hierarchical]} {
    if {$ref ni $units} {
      puts "assembled timing: [get_full_name $inst] is a $ref, which is no unit laid out"
      exit 1
    }
    if {[dict exists $unit_inst $ref]} {
      puts "assembled timing: $ref has more than one instance"
      exit 1
    }
    dict set unit_inst $ref [get_full_name $inst]
  } else {
    lappend top_cells [get_full_name $inst]
  }
}
foreach unit $units {
  if {![dict exists $unit_inst $unit]} {
    puts "assembled timing: $unit has no instance in mcc_top"
    exit 1
  }
}

# -----------------------------------------------------------------------------
# Wires
# -----------------------------------------------------------------------------

# SPEF name of an object name: characters other than letters, digits and
# underscores escaped, except the brackets of a bus bit where allowed
proc spef_name {name {bus_bit 0}} {
  set index {}
  if {$bus_bit && [regexp {^(.*)(\[[0-9]+\])$} $name -> name index]} {
  }
  regsub -all {([^A-Za-z0-9_])} $name {\\\1} name
  return "$name$index"
}

# The nets of mcc_top that reach a unit, each as a star of milliohm resistors
# from its first pin
set spef_file [file join $out_dir top_$corner.spef]
set spef [open $spef_file w]
puts $spef "*SPEF \"IEEE 1481-1998\""
puts $spef "*DESIGN \"mcc_top\""
puts $spef "*DATE \"\""
puts $spef "*VENDOR \"\""
puts $spef "*PROGRAM \"assembled_timing.tcl\""
puts $spef "*VERSION \"1\""
puts $spef "*DESIGN_FLOW \"NAME_SCOPE LOCAL\" \"PIN_CAP NONE\""
puts $spef "*DIVIDER /"
puts $spef "*DELIMITER :"
puts $spef "*BUS_DELIMITER \[\]"
puts $spef "*T_UNIT 1 NS"
puts $spef "*C_UNIT 1 PF"
puts $spef "*R_UNIT 1 OHM"
puts $spef "*L_UNIT 1 HENRY"
puts $spef ""
set joined_nets 0
foreach net [get_nets *] {
  set nodes {}
  set reaches_unit 0
  foreach pin [get_pins -quiet -of_objects $net] {
    set inst [get_property $pin instance]
    set node "[spef_name [get_full_name $inst]]:[spef_name [get_property $pin name] 1]"
    set dir [expr {[get_property $pin direction] eq "output" ? "O" : "I"}]
    lappend nodes [list "*I $node $dir" $node]
    if {[get_property $pin is_hierarchical]} {
      set reaches_unit 1
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    set node [spef_name [get_full_name $port] 1]
    set dir [expr {[get_property $port direction] eq "output" ? "O" : "I"}]
    lappend nodes [list "*P $node $dir" $node]
  }
  if {!$reaches_unit || [llength $nodes] < 2} {
    continue
  }
  puts $spef "*D_NET [spef_name [get_full_name $net] 1] 0"
  puts $spef "*CONN"
  foreach node $nodes {
    puts $spef [lindex $node 0]
  }
  puts $spef "*RES"
  set hub [lindex $nodes 0 1]
  set id 0
  foreach node [lrange $nodes 1 end] {
    puts $spef "[incr id] $hub [lindex $node 1] 0.001"
  }
  puts $spef "*END"
  puts $spef ""
  incr joined_nets
}
close $spef

# The nets of mcc_top first, so that each unit adds its part of a net that
# crosses its ports to the same network
read_spef $spef_file
foreach unit $units {
  read_spef -path [dict get $unit_inst $unit] [dict get $unit_files $unit spef]
}

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

source [file join $script_dir constraints.sdc]
source [file join $script_dir reset_timing.tcl]
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Clock balance
# -----------------------------------------------------------------------------

set clock_port [get_ports i_clk]

# Reference register of each unit, as its layout's constraints name it
proc unit_reference {unit inst sdc_file} {
  set sdc [open $sdc_file r]
  set text [read $sdc]
  close $sdc
  if {![regexp {\-reference_pin \[get_pins (\{[^\}]+\}|[^\]\s]+)\]} $text -> local]} {
    return {}
  }
  set local [string trim $local "{}"]
  set pin [get_pins -quiet "$inst/$local"]
  if {[llength $pin] != 1} {
    puts "assembled timing: reference pin $local of $unit not found under $inst"
    exit 1
  }
  return $pin
}

# Clock loads inside each unit: the wire arcs from the block's clock port
proc unit_clock_loads {inst} {
  set net [get_nets -quiet "$inst/i_clk"]
  if {[llength $net] == 0} {
    return {}
  }
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if {![get_property $pin is_hierarchical] && [get_property $pin direction] eq "input"} {
      lappend loads $pin
    }
  }
  return $loads
}

proc clock_arrival {pin} {
  return [get_property $pin arrival_max_rise]
}

set reference_pins [dict create]
set loads          [dict create]
foreach unit $units {
  set inst [dict get $unit_inst $unit]
  set pin [unit_reference $unit $inst [dict get $unit_files $unit sdc]]
  set unit_loads [unit_clock_loads $inst]
  if {[llength $pin] == 0 && [llength $unit_loads] == 0} {
    continue
  }
  if {[llength $pin] == 0 || [llength $unit_loads] == 0} {
    puts "assembled timing: $unit has a clock port or a reference register, not both"
    exit 1
  }
  dict set reference_pins $unit $pin
  dict set loads $unit $unit_loads
}

# Registers of mcc_top itself, clocked straight from the port
set top_clock_pins {}
foreach pin [get_pins -quiet -of_objects [get_nets i_clk]] {
  if {[get_full_name [get_property $pin instance]] in $top_cells} {
    lappend top_clock_pins $pin
  }
}

# Unit trees alone, from a clock port wire of no delay
dict for {unit unit_loads} $loads {
  foreach pin $unit_loads {
    set_assigned_delay -net -from $clock_port -to $pin 0
  }
}
set tree [dict create]
set arrival 0.0
dict for {unit pin} $reference_pins {
  set delay [clock_arrival $pin]
  dict set tree $unit $delay
  set arrival [expr {max($arrival, $delay)}]
}

# Each unit's clock port waits for the latest tree
set latency [dict create]
dict for {unit unit_loads} $loads {
  set wait [expr {$arrival - [dict get $tree $unit]}]
  dict set latency $unit $wait
  foreach pin $unit_loads {
    set_assigned_delay -net -from $clock_port -to $pin $wait
  }
}
foreach pin $top_clock_pins {
  set_assigned_delay -net -from $clock_port -to $pin $arrival
}

# The balance holds: every reference register, and the one that the block's
# ports count from (constraints.sdc), sees the edge at one time
dict set reference_pins mcc_top $reference_pin
dict for {unit pin} $reference_pins {
  set seen [clock_arrival $pin]
  if {abs($seen - $arrival) > 0.5} {
    puts "assembled timing: the reference register of $unit sees the clock at $seen, not $arrival"
    exit 1
  }
}
dict unset reference_pins mcc_top

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

set setup [worst_slack -max]
set hold  [worst_slack -min]

set paths_file [file join $out_dir assembled_${corner}_paths.rpt]
set paths [open $paths_file w]
puts $paths "Assembled timing of mcc_top at corner $corner"
puts $paths "Units: [llength $units], cells of mcc_top outside them: [llength $top_cells], nets of mcc_top joined to units: $joined_nets"
puts $paths [format "Clock at every reference register: %.1f ps" $arrival]
puts $paths "Reference of the block's ports: [get_full_name $reference_pin]"
puts $paths ""
puts $paths [format "%-18s %-40s %10s %10s" unit "reference register" "tree (ps)" "port (ps)"]
dict for {unit pin} $reference_pins {
  puts $paths [format "%-18s %-40s %10.1f %10.1f" $unit [get_full_name $pin] \
    [dict get $tree $unit] [dict get $latency $unit]]
}
puts $paths ""
puts $paths [format "Worst setup slack %.3f ps, worst hold slack %.3f ps" $setup $hold]
close $paths

# Worst paths of all, then those that cross a unit's port, which the units'
# own layouts time against the budgets alone
set unit_ports {}
dict for {unit inst} $unit_inst {
  foreach pin [get_pins -of_objects [get_cells $inst]] {
    if {[get_name $pin] ni {i_clk}} {
      lappend unit_ports $pin
    }
  }
}
foreach delay {max min} {
  report_checks -path_delay $delay -group_path_count 10 -format end >> $paths_file
  report_checks -path_delay $delay -fields {slew cap fanout} -digits 1 >> $paths_file
  report_checks -path_delay $delay -through $unit_ports -group_path_count 10 \
    -format end >> $paths_file
  report_checks -path_delay $delay -through $unit_ports -fields {slew cap fanout} \
    -digits 1 >> $paths_file
}

# Drivers without wires: those of the nets of mcc_top that reach no unit,
# and outputs that drive nothing, which the units' wires leave out; any other
# is a unit net that its wires lack. Drivers whose loads the wires reach in
# part lost one side of a net between units.
# A wire from the pin to another instance, ports included (an output of a
# full adder also reaches its own other output through the cell)
proc pin_has_loads {pin} {
  set inst [get_property $pin instance]
  foreach reached [get_fanout -from $pin -pin_levels 1] {
    if {[get_property $reached is_port] || [get_property $reached instance] ne $inst} {
      return 1
    }
  }
  return 0
}

set annotation_file [file join $out_dir parasitics_$corner.txt]
report_parasitic_annotation -report_unannotated > $annotation_file
set annotation [open $annotation_file r]
set annotation_lines [split [read $annotation] "\n"]
close $annotation
set count(unannotated) {}
set count(partial) {}
set without_loads 0
set of_top_nets 0
set unwired {}
foreach line $annotation_lines {
  if {[regexp {^Found ([0-9]+) unannotated drivers} $line -> found]} {
    set count(unannotated) $found
  } elseif {[regexp {^Found ([0-9]+) partially unannotated drivers} $line -> found]} {
    set count(partial) $found
  } elseif {[regexp {^ (\S+)$} $line -> name]} {
    set pin [get_pins -quiet $name]
    if {[llength $pin] == 0} {
      if {[llength [get_ports -quiet $name]] == 1} {
        incr of_top_nets
      } else {
        lappend unwired $name
      }
    } elseif {[get_full_name [get_property $pin instance]] in $top_cells} {
      incr of_top_nets
    } elseif {[pin_has_loads $pin]} {
      lappend unwired $name
    } else {
      incr without_loads
    }
  }
}
foreach key {unannotated partial} {
  if {$count($key) eq ""} {
    puts "assembled timing: no count of $key drivers in $annotation_file"
    exit 1
  }
}

set report_file [file join $out_dir assembled_$corner.rpt]
set report [open $report_file w]
foreach unit $units {
  if {[dict exists $reference_pins $unit]} {
    puts $report [format "unit %s tree %.3f clock_latency %.3f" $unit \
      [dict get $tree $unit] [dict get $latency $unit]]
  } else {
    puts $report "unit $unit no_clock"
  }
}
puts $report [format \
  "parasitics unannotated_drivers %d without_loads %d of_top_nets %d partial_drivers %d" \
  $count(unannotated) $without_loads $of_top_nets $count(partial)]
puts $report [format "corner %s setup_slack %.3f hold_slack %.3f" $corner $setup $hold]
close $report

foreach name [lrange $unwired 0 19] {
  puts "assembled timing: driver without wires on a net with loads: $name"
}
puts [format "assembled timing %s: setup slack %.1f ps, hold slack %.1f ps, %d s" \
  $corner $setup $hold [expr {[clock seconds] - $start}]]
