# =============================================================================
# synth.tcl : gatesyn synthesis of mcc_top on ASAP7
# =============================================================================

# Settings from synth.mk
set top        $::env(SYN_TOP)
set out_dir    $::env(SYN_OUT)
set file_list  $::env(SYN_FILE_LIST)
set extra_rtl  $::env(SYN_EXTRA_RTL)
set parameters $::env(SYN_PARAMS)
set sdc_file   $::env(SYN_SDC)
set cell_libs  $::env(SYN_CELL_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set lefs       $::env(SYN_LEFS)
set dont_use   $::env(SYN_DONT_USE)
set effort     $::env(SYN_EFFORT)
set mem_limit  $::env(SYN_MEMORY_MAX_BITS)
set keep_units $::env(SYN_KEEP_UNITS)
# Setup margin of the synthesis alone, in ps: the clock's uncertainty while
# the netlist is built, so that paths near the clock are built for less time
# than the period; the estimate's slack counts it too
set margin     [expr {[info exists ::env(SYN_CLOCK_MARGIN)] ? $::env(SYN_CLOCK_MARGIN) : 0}]

file mkdir $out_dir

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------

# Plain paths, +incdir+ and +define+, as in the simulator's lists
proc read_file_list {list_file} {
  set sources {}
  set fh [open $list_file r]
  foreach line [split [read $fh] "\n"] {
    regsub {//.*$|#.*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { read_rtl -include $dir }
        }
      } elseif {[string match +define+* $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { read_rtl -define $define }
        }
      } else {
        lappend sources $word
      }
    }
  }
  close $fh
  return $sources
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

set_thread_count $::env(SYN_THREADS)

# Standard cells first, since the first library sets the time unit
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib
}
foreach lef $lefs {
  read_lef $lef
}
set_dont_use $dont_use
set_memory_limit $mem_limit
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set sources [concat [read_file_list $file_list] $extra_rtl]
read_rtl -top $top -define MCC_RAM_MACROS=1 -ignore_assertions
foreach parameter $parameters {
  read_rtl -parameter $parameter
}
read_rtl {*}$sources

# Registers keep their polarity for the equivalence check, and every
# synchronous reset gets a gate that clears X in a gate-level simulation
set_reset_inputs i_rst_n
set_reset_gates -where_needed
set_design_rules -same_polarity

# Units laid out one by one keep the ports of their text
if {[llength $keep_units] > 0} {
  set_keep_hierarchy -ports {*}$keep_units
}

link_design $top
read_sdc $sdc_file
if {$margin > 0} {
  set_clock_uncertainty -setup $margin [all_clocks]
}

# -----------------------------------------------------------------------------
# Build and reports
# -----------------------------------------------------------------------------

synthesize -effort $effort -stages $out_dir/stages

write_netlist $out_dir/$top.v

report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_worst_slack -max > $out_dir/slack.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
