rtl/mcc_pkg.sv
rtl/mcc_reg_pkg.sv
rtl/mcc_gf_pkg.sv
rtl/mcc_tp_pkg.sv
rtl/mcc_bw_pkg.sv
rtl/mcc_sm_pkg.sv
rtl/mcc_dc_pkg.sv
rtl/mcc_addr_map.sv
rtl/mcc_burst_writer.sv
rtl/mcc_bw_merge.sv
rtl/mcc_bw_state.sv
rtl/mcc_bw_pick.sv
rtl/mcc_bw_read.sv
rtl/mcc_bw_build.sv
rtl/mcc_bw_mark.sv
rtl/mcc_bw_done.sv
rtl/mcc_chipkill.sv
rtl/mcc_ck_check.sv
rtl/mcc_ck_encode.sv
rtl/mcc_ck_locate.sv
rtl/mcc_ck_syndrome.sv
rtl/mcc_compressor.sv
rtl/mcc_dc_arb.sv
rtl/mcc_dc_cmp.sv
rtl/mcc_dc_dsreq.sv
rtl/mcc_dc_flush.sv
rtl/mcc_dc_lock.sv
rtl/mcc_dc_mark.sv
rtl/mcc_dc_mshr.sv
rtl/mcc_dc_mshr_hold.sv
rtl/mcc_dc_mshr_list.sv
rtl/mcc_dc_outq.sv
rtl/mcc_dc_place.sv
rtl/mcc_dc_probe.sv
rtl/mcc_dc_select.sv
rtl/mcc_dc_state.sv
rtl/mcc_dc_update.sv
rtl/mcc_dc_wbq.sv
rtl/mcc_dc_wbuf.sv
rtl/mcc_decompressor.sv
rtl/mcc_desc_cache.sv
rtl/mcc_desc_prefetch.sv
rtl/mcc_fifo.sv
rtl/mcc_hazard_chain.sv
rtl/mcc_host_port.sv
rtl/mcc_hp_border.sv
rtl/mcc_hp_rorder.sv
rtl/mcc_hp_split.sv
rtl/mcc_ma_idpool.sv
rtl/mcc_ma_resp.sv
rtl/mcc_ma_age.sv
rtl/mcc_ma_select.sv
rtl/mcc_ma_skid.sv
rtl/mcc_mem_arbiter.sv
rtl/mcc_ram_1r1w.sv
rtl/mcc_ram_1r1w_lanes.sv
rtl/mcc_ram_1rw.sv
rtl/mcc_ram_1rw_lanes.sv
rtl/mcc_ram_macro_array.sv
rtl/mcc_regfile.sv
rtl/mcc_rf_log.sv
rtl/mcc_rh_queue.sv
rtl/mcc_rh_table.sv
rtl/mcc_rowhammer.sv
rtl/mcc_scrubber.sv
rtl/mcc_sm_cand.sv
rtl/mcc_sm_full.sv
rtl/mcc_sm_recomp.sv
rtl/mcc_sm_stack.sv
rtl/mcc_space_mgr.sv
rtl/mcc_tp_alloc.sv
rtl/mcc_tp_bc_open.sv
rtl/mcc_tp_bc_groups.sv
rtl/mcc_tp_bc_read.sv
rtl/mcc_tp_burst_check.sv
rtl/mcc_tp_line_check.sv
rtl/mcc_tp_oldest.sv
rtl/mcc_tp_park_read.sv
rtl/mcc_tp_wish.sv
rtl/mcc_tp_slot.sv
rtl/mcc_tp_sched.sv
rtl/mcc_tp_cmp_path.sv
rtl/mcc_tp_return.sv
rtl/mcc_tp_status.sv
rtl/mcc_tp_errors.sv
rtl/mcc_tp_writes.sv
rtl/mcc_tracker_pool.sv
rtl/mcc_top.sv
