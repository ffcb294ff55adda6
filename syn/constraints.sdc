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

# Most unit outputs come from a register, so by default an output takes a
# small share and an input the rest
set default_output_share 0.30
set default_input_share  0.65

# The registers of mcc_top itself (the age counter and the command starts)
# drive unit inputs as registered outputs do
set top_register_share 0.30

# The block's own ports, those of mcc_top and the unit ports wired to them,
# leave a fifth of the period outside the block
set block_share 0.80
set block_ports {
  mcc_regfile     {i_awvalid o_awready i_awaddr i_wvalid o_wready i_wdata i_wstrb o_bvalid
                   i_bready o_bresp i_arvalid o_arready i_araddr o_rvalid i_rready o_rdata
                   o_rresp o_irq}
  mcc_host_port   {i_awvalid o_awready i_awid i_awaddr i_awlen i_awsize i_awburst i_wvalid
                   o_wready i_wdata i_wstrb i_wlast o_bvalid i_bready o_bid o_bresp i_arvalid
                   o_arready i_arid i_araddr i_arlen i_arsize i_arburst o_rvalid i_rready
                   o_rid o_rdata o_rresp o_rlast}
  mcc_mem_arbiter {o_awvalid i_awready o_awid o_awaddr o_awlen o_awsize o_awburst o_wvalid
                   i_wready o_wdata o_wstrb o_wuser o_wlast i_bvalid o_bready i_bid i_bresp
                   o_arvalid i_arready o_arid o_araddr o_arlen o_arsize o_arburst i_rvalid
                   o_rready i_rid i_rdata i_ruser i_rresp i_rlast o_nrr_valid i_nrr_ready
                   o_nrr_subch o_nrr_rank o_nrr_bank o_nrr_row}
}

# Ports with another share, by unit and port (bus ports by name): outputs
# with logic after their registers or from inputs, and the inputs they drive,
# which keep the rest of the period
set port_shares {
  mcc_desc_cache    o_req_ready        0.65
  mcc_tracker_pool  i_pipe_ready       0.30
  mcc_desc_cache    o_bg_ready         0.65
  mcc_space_mgr     i_bg_ready         0.30
  mcc_scrubber      i_bg_ready         0.30
  mcc_tracker_pool  o_mark_busy_gran   0.25
  mcc_desc_cache    i_mark_busy_gran   0.70
  mcc_desc_cache    o_mark_done_gran   0.50
  mcc_tracker_pool  i_mark_done_gran   0.45
  mcc_desc_cache    o_free_chunk       0.50
  mcc_desc_cache    o_free_valid       0.50
  mcc_space_mgr     i_free_chunk       0.45
  mcc_space_mgr     i_free_valid       0.45
  mcc_desc_cache    o_pf_ready         0.45
  mcc_desc_prefetch i_pf_ready         0.50
  mcc_desc_cache    o_err_rec          0.45
  mcc_tracker_pool  o_err_rec          0.45
  mcc_regfile       i_err_rec          0.50
  mcc_desc_cache    o_mark_busy_sburst 0.35
  mcc_desc_cache    o_mark_busy_seg    0.35
  mcc_tracker_pool  i_mark_sburst      0.60
  mcc_tracker_pool  i_mark_seg         0.60
  mcc_desc_cache    o_stk_pop          0.35
  mcc_space_mgr     i_stk_pop          0.60
  mcc_space_mgr     o_rc_ready         0.67
  mcc_desc_cache    i_rc_ready         0.28
  mcc_space_mgr     o_wish_ready       0.65
  mcc_regfile       o_cfg              0.28
  mcc_space_mgr     i_cfg              0.67
  mcc_tracker_pool  i_wish_ready       0.30
  mcc_space_mgr     o_ds_wdata         0.60
  mcc_mem_arbiter   i_req_wdata        0.35
  mcc_mem_arbiter   i_req_mask         0.50
  mcc_tracker_pool  o_ds_mask          0.45
  mcc_space_mgr     o_ds_req           0.30
  mcc_space_mgr     o_ds_valid         0.30
  mcc_mem_arbiter   i_req              0.65
  mcc_mem_arbiter   i_req_valid        0.65
  mcc_space_mgr     o_bg_req           0.35
  mcc_space_mgr     o_bg_valid         0.35
  mcc_desc_cache    i_bg_req           0.60
  mcc_desc_cache    i_bg_valid         0.60
  mcc_space_mgr     o_seg_query        0.35
  mcc_tracker_pool  i_seg_query        0.60
  mcc_space_mgr     o_stack_empty      0.35
  mcc_space_mgr     o_ev_init_done     0.45
  mcc_regfile       i_status           0.60
  mcc_regfile       i_irq_ev           0.50
  mcc_host_port     o_mrg_rd_ready     0.75
  mcc_burst_writer  i_rb_ready         0.20
  mcc_host_port     o_req              0.45
  mcc_tracker_pool  i_req              0.50
  mcc_host_port     o_mrg_rd_data      0.55
  mcc_burst_writer  i_rb_data          0.40
  mcc_host_port     o_rsent_valid      0.35
  mcc_tracker_pool  i_rsent_valid      0.60
  mcc_burst_writer  o_wbuf_re          0.50
  mcc_burst_writer  o_wbuf_slot        0.50
  mcc_tracker_pool  i_wbuf_re          0.45
  mcc_tracker_pool  i_wbuf_slot        0.45
  mcc_burst_writer  o_brel_valid       0.45
  mcc_tracker_pool  i_bw_brel_valid    0.50
  mcc_burst_writer  o_done_valid       0.45
  mcc_burst_writer  o_done_slot        0.40
  mcc_tracker_pool  i_bw_done_valid    0.50
  mcc_tracker_pool  i_bw_done_slot     0.55
  mcc_burst_writer  o_land_valid       0.35
  mcc_host_port     i_land_valid       0.60
  mcc_burst_writer  o_mark_seg         0.35
  mcc_burst_writer  o_mark_sburst      0.35
  mcc_burst_writer  o_mark_gran        0.35
  mcc_burst_writer  o_mark_burst       0.35
  mcc_desc_cache    i_mark_seg         0.60
  mcc_desc_cache    i_mark_sburst      0.60
  mcc_desc_cache    i_mark_gran        0.60
  mcc_desc_cache    i_mark_burst       0.60
  mcc_burst_writer  o_rb_slot          0.35
  mcc_host_port     i_mrg_rd_slot      0.60
  mcc_tracker_pool  o_ret_valid        0.425
  mcc_tracker_pool  o_ret_slot         0.425
  mcc_tracker_pool  o_ret_data         0.425
  mcc_tracker_pool  o_ret_resp         0.425
  mcc_tracker_pool  o_ret_to_host      0.425
  mcc_host_port     i_ret_valid        0.525
  mcc_host_port     i_ret_slot         0.525
  mcc_host_port     i_ret_data         0.525
  mcc_host_port     i_ret_resp         0.525
  mcc_host_port     i_ret_to_host      0.525
  mcc_tracker_pool  o_alloc_slot       0.45
  mcc_host_port     i_alloc_slot       0.50
  mcc_tracker_pool  o_mrg_ready        0.45
  mcc_burst_writer  i_mrg_ready        0.50
  mcc_tracker_pool  o_grp              0.35
  mcc_burst_writer  i_grp              0.60
  mcc_tracker_pool  o_wbuf_data        0.35
  mcc_tracker_pool  o_wbuf_strb        0.35
  mcc_burst_writer  i_wbuf_data        0.60
  mcc_burst_writer  i_wbuf_strb        0.60
  mcc_tracker_pool  o_scrub_held       0.50
  mcc_scrubber      i_fix_held         0.45
  mcc_mem_arbiter   o_rsp              0.45
  mcc_mem_arbiter   o_rsp_valid        0.45
  mcc_mem_arbiter   o_rsp_data         0.45
  mcc_tracker_pool  i_rsp              0.50
  mcc_tracker_pool  i_rsp_valid        0.50
  mcc_tracker_pool  i_rsp_data         0.50
  mcc_desc_cache    i_rsp              0.50
  mcc_desc_cache    i_rsp_valid        0.50
  mcc_desc_cache    i_rsp_data         0.50
  mcc_space_mgr     i_rsp              0.50
  mcc_space_mgr     i_rsp_valid        0.50
  mcc_space_mgr     i_rsp_data         0.50
  mcc_burst_writer  i_rsp              0.50
  mcc_burst_writer  i_rsp_valid        0.50
  mcc_burst_writer  i_rsp_data         0.50
  mcc_scrubber      i_rsp              0.50
  mcc_scrubber      i_rsp_valid        0.50
  mcc_scrubber      i_rsp_data         0.50
  mcc_mem_arbiter   o_stat_rh_request  0.45
  mcc_regfile       i_stat_ev          0.50
  mcc_regfile       o_err_ready        0.50
  mcc_tracker_pool  i_err_ready        0.45
  mcc_desc_cache    i_err_ready        0.45
  mcc_space_mgr     i_err_ready        0.45
  mcc_scrubber      i_err_ready        0.45
  mcc_space_mgr     o_free_ready       0.45
  mcc_desc_cache    i_free_ready       0.50
  mcc_tracker_pool  o_write_ok         0.25
  mcc_host_port     i_write_ok         0.70
  mcc_host_port     o_req_valid        0.50
  mcc_tracker_pool  i_req_valid        0.45
  mcc_burst_writer  o_mrg_take         0.45
  mcc_tracker_pool  i_mrg_take         0.50
  mcc_mem_arbiter   o_ev_uncorr        0.45
  mcc_mem_arbiter   o_ev_corrected     0.45
  mcc_desc_cache    o_rc_seg           0.35
  mcc_desc_cache    o_rc_write         0.35
  mcc_desc_cache    o_rc_grow          0.35
  mcc_space_mgr     i_rc_seg           0.60
  mcc_space_mgr     i_rc_write         0.60
  mcc_space_mgr     i_rc_grow          0.60
}

# Earliest change of every port: an input changes no earlier than
# min_change after the edge, and every output holds its value until then
# (set_output_delay -min is the negative of that time: it asks for an
# arrival at or after it). At the fast corner the fastest flip-flop of the
# library reaches an output of 2 fF 36.5 ps after its clock and a flip-flop's
# hold time is at most 8.4 ps, so a register at either side of a port meets
# the figure with some margin.
set min_change 20

# current_design is a name in the router and an object handle in synthesis
set unit [current_design]
if {![regexp {^\w+$} $unit]} {
  set unit [get_name $unit]
}

proc mcc_port_share {unit name direction} {
  global port_shares block_share block_ports default_input_share default_output_share
  regsub {\[[0-9]+\]$} $name {} base
  if {$unit eq "mcc_top"} {
    return $block_share
  }
  foreach {share_unit share_ports} $block_ports {
    if {$share_unit eq $unit && $base in $share_ports} {
      return $block_share
    }
  }
  foreach {share_unit share_port share} $port_shares {
    if {$share_unit eq $unit && $share_port eq $base} {
      return $share
    }
  }
  if {$direction eq "input"} {
    return $default_input_share
  }
  return $default_output_share
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set input_groups  [dict create]
set output_groups [dict create]
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {$name ni {i_clk i_rst_n}} {
    dict lappend input_groups [mcc_port_share $unit $name input] $port
  }
}
foreach port [all_outputs] {
  dict lappend output_groups [mcc_port_share $unit [get_name $port] output] $port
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
