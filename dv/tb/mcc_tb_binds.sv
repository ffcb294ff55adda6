// ============================================================================
// mcc_tb_binds.sv : checkers bound into the design's instances
// ============================================================================

bind mcc_sm_stack mcc_chunk_check #(
  .DEPTH   (DEPTH),
  .BLOCK   (BLOCK),
  .CHUNK_W (CHUNK_W),
  .COUNT_W (COUNT_W)
) u_chunk_check (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_clear          (i_clear),
  .i_pop            (take),
  .i_top_chunk      (o_top_chunk),
  .i_push           (push),
  .i_push_chunk     (i_push_chunk),
  .i_set_blocks     (i_set_blocks),
  .i_blocks         (i_blocks),
  .i_xfer_valid     (o_xfer_valid),
  .i_xfer_ready     (i_xfer_ready),
  .i_xfer_write     (o_xfer_write),
  .i_xfer_block     (o_xfer_block),
  .i_xfer_data      (o_xfer_data),
  .i_land           (land_ok),
  .i_land_data      (i_xfer_data),
  .i_depth          (depth_r + DEPTH_W'(o_offered)),
  .i_held_blocks    (blocks_r),
  .i_refill_pending (refill_r)
);

bind mcc_rowhammer mcc_rh_bound_check #(
  .BANK_W  (BANK_W),
  .ROW_W   (ROW_W),
  .ENTRIES (ENTRIES),
  .COUNT_W (COUNT_W)
) u_bound_check (
  .i_clk              (i_clk),
  .i_rst_n            (i_rst_n),
  .i_threshold        (i_threshold),
  .i_issue_valid      (i_issue_valid),
  .i_issue_bank       (i_issue_bank),
  .i_issue_row        (i_issue_row),
  .i_nrr_valid        (o_nrr_valid),
  .i_nrr_ready        (i_nrr_ready),
  .i_nrr_bank         (o_nrr_bank),
  .i_nrr_row          (o_nrr_row),
  .i_clear            (o_clear),
  .i_window_threshold (o_threshold),
  .i_obs_valid        (o_obs_valid),
  .i_obs_bank         (o_obs_bank),
  .i_obs_row          (o_obs_row),
  .i_obs_request      (o_obs_request),
  .i_obs_table        (o_obs_table)
);

bind mcc_top mcc_mark_check #(
  .TRACKERS (TRACKERS)
) u_mark_check (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_cmp_valid   (u_desc_cache.mark_upd),
  .i_cmp_seg     (u_desc_cache.b_req_r.seg),
  .i_cmp_before  (u_desc_cache.desc_cur.poison),
  .i_cmp_after   (u_desc_cache.mark_cmp_desc.poison),
  .i_fill_valid  (u_desc_cache.fill_write && u_desc_cache.mark_fill_apply),
  .i_fill_seg    (u_desc_cache.fill_seg),
  .i_fill_before (u_desc_cache.fill_head_desc.poison),
  .i_fill_after  (u_desc_cache.mark_fill_desc.poison),
  .i_own_valid   (u_desc_cache.mark_rd_data && !u_desc_cache.fill_head_bad),
  .i_own_seg     (u_desc_cache.u_mark.seg_r),
  .i_own_before  (u_desc_cache.fill_head_desc.poison),
  .i_own_after   (u_desc_cache.mark_fill_desc.poison),
  .i_phase       (u_tracker_pool.phase),
  .i_line_addr   (u_tracker_pool.line_addr_r)
);

bind mcc_top mcc_park_check #(
  .TRACKERS (TRACKERS)
) u_park_check (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  // Parked writes wait for the end of init, when they are all retried
  .i_clear         (u_space_mgr.o_init_busy || u_space_mgr.init_unpark_r),
  .i_phase         (u_tracker_pool.phase),
  .i_line_addr     (u_tracker_pool.line_addr_r),
  .i_wish          (u_tracker_pool.u_wish.wish_r),
  .i_wish_valid    (wish_valid),
  .i_wish_seg      (wish_seg),
  .i_drop          (rc_drop),
  .i_drop_slot     (rc_drop_slot),
  .i_stage_valid   (u_desc_cache.u_outq.valid_r),
  .i_stage_write   (u_desc_cache.u_outq.write_r),
  .i_stage_seg     (u_desc_cache.u_outq.seg_r),
  // Entries are {seg, write, grow}; the check takes {seg, write}
  .i_rcq_entry     ({u_desc_cache.u_outq.u_rc_q.mem_r[3][$bits(mcc_pkg::grow_t) +: mcc_pkg::SEG_W + 1],
                     u_desc_cache.u_outq.u_rc_q.mem_r[2][$bits(mcc_pkg::grow_t) +: mcc_pkg::SEG_W + 1],
                     u_desc_cache.u_outq.u_rc_q.mem_r[1][$bits(mcc_pkg::grow_t) +: mcc_pkg::SEG_W + 1],
                     u_desc_cache.u_outq.u_rc_q.mem_r[0][$bits(mcc_pkg::grow_t) +: mcc_pkg::SEG_W + 1]}),
  .i_rcq_head      (u_desc_cache.u_outq.u_rc_q.rd_ptr_r),
  .i_rcq_count     (u_desc_cache.u_outq.u_rc_q.count_r),
  .i_wq_valid      (u_space_mgr.u_cand.wq_valid_r),
  .i_wq_seg        (u_space_mgr.u_cand.wq_seg_r),
  .i_busy_write    (recomp_write),
  .i_busy_seg      (seg_query),
  .i_full_valid    (u_space_mgr.u_full.valid_r),
  .i_full_seg      ({u_space_mgr.u_full.seg_r[7], u_space_mgr.u_full.seg_r[6],
                     u_space_mgr.u_full.seg_r[5], u_space_mgr.u_full.seg_r[4],
                     u_space_mgr.u_full.seg_r[3], u_space_mgr.u_full.seg_r[2],
                     u_space_mgr.u_full.seg_r[1], u_space_mgr.u_full.seg_r[0]}),
  .i_full_overflow (u_space_mgr.u_full.overflow_r),
  .i_full_add      (u_space_mgr.rc_full),
  .i_full_add_seg  (u_space_mgr.rc_seg),
  .i_unpark        (unpark),
  .i_unpark_seg    (unpark_seg),
  .i_unpark_other  (unpark_other),
  .i_seg_query     (seg_query)
);

bind mcc_burst_writer mcc_bw_group_check #(
  .TRACKERS (TRACKERS)
) u_group_check (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_grp_valid  (i_grp_valid),
  .i_grp_ready  (o_grp_ready),
  .i_grp        (i_grp),
  .i_ds_valid   (o_ds_valid),
  .i_ds_ready   (i_ds_ready),
  .i_ds_req     (o_ds_req),
  .i_brel_valid (o_brel_valid),
  .i_brel_slot  (o_brel_slot)
);
