// ============================================================================
// mcc_top.sv : Mobridge-MCC compression controller top level
// ============================================================================

module mcc_top
  import mcc_pkg::*;
#(
  parameter int DESC_ENTRIES = 2048,
  parameter int TRACKERS     = 128,
  parameter bit PREFETCH_EN  = 1'b1,
  parameter bit ROWHAMMER_EN = 1'b1,
  parameter bit SCRUB_EN     = 1'b1
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Host AXI4 slave
  input  logic                        i_host_awvalid,
  output logic                        o_host_awready,
  input  logic [HOST_ID_W-1:0]        i_host_awid,
  input  logic [HOST_ADDR_W-1:0]      i_host_awaddr,
  input  logic [7:0]                  i_host_awlen,
  input  logic [2:0]                  i_host_awsize,
  input  logic [1:0]                  i_host_awburst,
  input  logic                        i_host_wvalid,
  output logic                        o_host_wready,
  input  logic [HOST_DATA_W-1:0]      i_host_wdata,
  input  logic [HOST_STRB_W-1:0]      i_host_wstrb,
  input  logic                        i_host_wlast,
  output logic                        o_host_bvalid,
  input  logic                        i_host_bready,
  output logic [HOST_ID_W-1:0]        o_host_bid,
  output logic [1:0]                  o_host_bresp,
  input  logic                        i_host_arvalid,
  output logic                        o_host_arready,
  input  logic [HOST_ID_W-1:0]        i_host_arid,
  input  logic [HOST_ADDR_W-1:0]      i_host_araddr,
  input  logic [7:0]                  i_host_arlen,
  input  logic [2:0]                  i_host_arsize,
  input  logic [1:0]                  i_host_arburst,
  output logic                        o_host_rvalid,
  input  logic                        i_host_rready,
  output logic [HOST_ID_W-1:0]        o_host_rid,
  output logic [HOST_DATA_W-1:0]      o_host_rdata,
  output logic [1:0]                  o_host_rresp,
  output logic                        o_host_rlast,

  // AXI4-Lite register slave
  input  logic                        i_lite_awvalid,
  output logic                        o_lite_awready,
  input  logic [LITE_ADDR_W-1:0]      i_lite_awaddr,
  input  logic                        i_lite_wvalid,
  output logic                        o_lite_wready,
  input  logic [LITE_DATA_W-1:0]      i_lite_wdata,
  input  logic [LITE_DATA_W/8-1:0]    i_lite_wstrb,
  output logic                        o_lite_bvalid,
  input  logic                        i_lite_bready,
  output logic [1:0]                  o_lite_bresp,
  input  logic                        i_lite_arvalid,
  output logic                        o_lite_arready,
  input  logic [LITE_ADDR_W-1:0]      i_lite_araddr,
  output logic                        o_lite_rvalid,
  input  logic                        i_lite_rready,
  output logic [LITE_DATA_W-1:0]      o_lite_rdata,
  output logic [1:0]                  o_lite_rresp,

  // Downstream AXI4 master
  output logic                        o_mem_awvalid,
  input  logic                        i_mem_awready,
  output logic [DS_ID_W-1:0]          o_mem_awid,
  output logic [DRAM_ADDR_W-1:0]      o_mem_awaddr,
  output logic [7:0]                  o_mem_awlen,
  output logic [2:0]                  o_mem_awsize,
  output logic [1:0]                  o_mem_awburst,
  output logic                        o_mem_wvalid,
  input  logic                        i_mem_wready,
  output logic [DS_DATA_W-1:0]        o_mem_wdata,
  output logic [DS_DATA_W/8-1:0]      o_mem_wstrb,
  output logic [DS_USER_W-1:0]        o_mem_wuser,
  output logic                        o_mem_wlast,
  input  logic                        i_mem_bvalid,
  output logic                        o_mem_bready,
  input  logic [DS_ID_W-1:0]          i_mem_bid,
  input  logic [1:0]                  i_mem_bresp,
  output logic                        o_mem_arvalid,
  input  logic                        i_mem_arready,
  output logic [DS_ID_W-1:0]          o_mem_arid,
  output logic [DRAM_ADDR_W-1:0]      o_mem_araddr,
  output logic [7:0]                  o_mem_arlen,
  output logic [2:0]                  o_mem_arsize,
  output logic [1:0]                  o_mem_arburst,
  input  logic                        i_mem_rvalid,
  output logic                        o_mem_rready,
  input  logic [DS_ID_W-1:0]          i_mem_rid,
  input  logic [DS_DATA_W-1:0]        i_mem_rdata,
  input  logic [DS_USER_W-1:0]        i_mem_ruser,
  input  logic [1:0]                  i_mem_rresp,
  input  logic                        i_mem_rlast,

  // Neighbour-refresh requests
  output logic                        o_nrr_valid,
  input  logic                        i_nrr_ready,
  output logic                        o_nrr_subch,
  output logic                        o_nrr_rank,
  output logic [MAP_BANK_W-1:0]       o_nrr_bank,
  output logic [MAP_ROW_W-1:0]        o_nrr_row,

  output logic                        o_irq
);

  localparam int HSLOT_W     = $clog2(TRACKERS);
  localparam int ERR_SOURCES = 5;
  localparam int REQUESTERS  = 5;
  localparam int REQ_LINE    = 0;
  localparam int REQ_BW      = 1;
  localparam int REQ_DESC    = 2;
  localparam int REQ_SPACE   = 3;
  localparam int REQ_SCRUB   = 4;

  // ==========================================================================
  // Age stamps
  // ==========================================================================

  logic [AGE_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  cfg_t                       cfg;
  cmd_t                       cmd;
  cmd_t                       cmd_go;
  logic                       cmd_refused;
  status_t                    status;
  stat_ev_t                   stat_ev;
  logic [IRQ_SOURCES-1:0]     irq_ev;

  logic [ERR_SOURCES-1:0]     err_valid;
  logic [ERR_SOURCES-1:0]     err_ready;
  err_rec_t [ERR_SOURCES-1:0] err_rec;
  logic [ERR_SOURCES-1:0]     err_lost;
  logic                       tp_err_lost;
  logic                       fail_valid;
  err_rec_t                   fail_rec;

  // Source 0 is never refused by the register file, and source 4 is idle
  // without the scrubber
  logic                       unused_err_ready;

  assign unused_err_ready = err_ready[0] | (SCRUB_EN ? 1'b0 : err_ready[4]);

  // Records dropped at their source, before they reach the log; only the
  // tracker pool can drop one
  assign err_lost = {{(ERR_SOURCES - 2) {1'b0}}, tp_err_lost, 1'b0};

  // host port and tracker pool
  logic                       hreq_valid;
  logic                       hreq_read_ready;
  logic                       hreq_write_ready;
  host_req_t                  hreq;
  logic [HOST_DATA_W-1:0]     hreq_wdata;
  logic [HOST_STRB_W-1:0]     hreq_wstrb;
  logic [HSLOT_W-1:0]         alloc_slot;
  logic                       write_ok;

  logic                       ret_valid;
  logic [HSLOT_W-1:0]         ret_slot;
  logic [HOST_DATA_W-1:0]     ret_data;
  logic [1:0]                 ret_resp;
  logic                       ret_to_host;
  logic                       land_valid;
  logic [HSLOT_W-1:0]         land_slot;
  logic [DS_DATA_W-1:0]       land_data;

  logic                       wdone_valid;
  logic [HSLOT_W-1:0]         wdone_slot;
  logic [1:0]                 wdone_resp;
  logic                       rsent_valid;
  logic [HSLOT_W-1:0]         rsent_slot;

  // descriptor pipeline
  logic                       pipe_valid;
  logic                       pipe_ready;
  logic                       pipe_write_room;
  pipe_req_t                  pipe_req;
  logic                       bop_valid;
  burst_op_t                  bop;
  bop_mask_t                  bop_mask;
  logic                       scrub_looked;
  logic                       scrub_held;

  logic [1:0]                 bg_valid;
  logic [1:0]                 bg_ready;
  pipe_req_t [1:0]            bg_req;
  desc_t                      bg_desc;

  // burst writer
  logic                       grp_valid;
  logic                       grp_ready;
  group_t                     grp;
  logic                       wbuf_re;
  logic [HSLOT_W-1:0]         wbuf_slot;
  logic [HOST_DATA_W-1:0]     wbuf_data;
  logic [HOST_STRB_W-1:0]     wbuf_strb;
  logic                       bw_done_valid;
  logic                       bw_done_ready;
  logic [SLOT_W-1:0]          bw_done_slot;
  logic [1:0]                 bw_done_resp;
  logic                       bw_brel_valid;
  logic [SLOT_W-1:0]          bw_brel_slot;
  logic                       mark_valid;
  logic                       mark_ready;
  logic [SEG_W-1:0]           mark_seg;
  logic [SBURST_W-1:0]        mark_sburst;
  logic [GRANULES-1:0]        mark_gran;
  logic [BURST_ADDR_W-1:0]    mark_burst;
  logic                       mark_done;
  logic [SEG_W-1:0]           mark_busy_seg;
  logic [SBURST_W-1:0]        mark_busy_sburst;
  logic [GRANULES-1:0]        mark_busy_gran;
  logic [BURST_ADDR_W-1:0]    mark_done_burst;
  logic [GRANULES-1:0]        mark_done_gran;
  logic                       mrg_pend_valid;
  logic [HSLOT_W-1:0]         mrg_pend_slot;
  logic                       mrg_take;
  logic                       rb_valid;
  logic                       rb_ready;
  logic [HSLOT_W-1:0]         rb_slot;
  logic                       rb_data_valid;
  logic [HOST_DATA_W-1:0]     rb_data;
  logic                       mrg_valid;
  logic                       mrg_ready;
  logic [HSLOT_W-1:0]         mrg_slot;
  logic [HOST_DATA_W-1:0]     mrg_data;

  // space manager
  logic                       stk_valid;
  logic [CHUNK_W-1:0]         stk_chunk;
  logic                       stk_next_valid;
  logic [CHUNK_W-1:0]         stk_next_chunk;
  logic                       stk_pop;
  logic                       free_valid;
  logic                       free_ready;
  logic [CHUNK_W-1:0]         free_chunk;
  logic                       lock_valid;
  logic [SEG_W-1:0]           lock_seg;
  desc_t                      lock_desc;
  logic                       rc_valid;
  logic                       rc_ready;
  logic [SEG_W-1:0]           rc_seg;
  logic                       rc_write;
  grow_t                      rc_grow;
  logic                       rc_drop;
  logic [SLOT_W-1:0]          rc_drop_slot;
  logic                       wish_valid;
  logic                       wish_ready;
  logic [SEG_W-1:0]           wish_seg;
  logic                       recomp_write;
  logic                       hole_valid;
  logic [SEG_W-1:0]           hole_seg;
  logic [SEG_W-1:0]           seg_query;
  logic                       seg_busy;
  logic                       seg_demand;
  logic                       unpark;
  logic                       unpark_seg;
  logic                       unpark_other;
  logic [7:0]                 parked;
  logic                       dealloc_retired;
  logic                       recomp_demand;
  logic [AGE_W-1:0]           recomp_demand_age;
  logic                       park_wait;
  logic [AGE_W-1:0]           park_wait_age;
  logic                       scrub_wait;
  logic [AGE_W-1:0]           scrub_wait_age;
  logic                       promote_recomp;
  logic [AGE_W-1:0]           promote_recomp_age;

  // flush
  logic                       hold;
  logic                       idle;
  logic                       quiesced;
  logic                       init_quiet;
  logic                       flush_busy;
  logic                       flush_done;

  // prefetch
  logic                       demand_valid;
  logic [SEG_W-1:0]           demand_seg;
  logic                       pf_valid;
  logic                       pf_ready;
  logic [SEG_W-1:0]           pf_seg;
  logic                       pf_late;

  // downstream
  logic [REQUESTERS-1:0]                ds_valid;
  logic [REQUESTERS-1:0]                ds_ready;
  ds_req_t [REQUESTERS-1:0]             ds_req;
  ds_mask_t [REQUESTERS-1:0]            ds_mask;
  logic [REQUESTERS-1:0][DS_DATA_W-1:0] ds_wdata;
  logic                                 rsp_valid;
  ds_rsp_t                              rsp;
  logic [DS_DATA_W-1:0]                 rsp_data;
  logic                                 rsp_hold;

  logic [ALL_DEVICES-1:0][15:0] dev_count;
  logic [ALL_DEVICES-1:0]       failed;
  logic                         ev_dev_failed;
  logic                         ev_corrected;
  logic                         ev_uncorr;

  // space manager status
  logic                       init_done;
  logic                       init_busy;
  logic                       init_hold;
  logic                       init_clear;
  logic                       init_idle;
  logic                       dealloc_busy;
  logic                       recomp_busy;
  logic                       stack_empty;
  logic [6:0]                 stack_depth;
  logic [CHUNK_W-1:0]         free_chunks;
  logic                       ev_init_done;
  logic                       ev_dealloc_done;
  logic                       ev_stack_empty;

  // statistics
  logic                       stat_read;
  logic                       stat_write;
  logic                       stat_hit;
  logic                       stat_miss;
  logic                       stat_pf_issued;
  logic                       stat_pf_useful;
  logic                       stat_bg_slot;
  logic                       stat_rh_request;

  // ==========================================================================
  // Registers
  // ==========================================================================

  mcc_regfile #(
    .ERR_SOURCES (ERR_SOURCES)
  ) u_regfile (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_awvalid    (i_lite_awvalid),
    .o_awready    (o_lite_awready),
    .i_awaddr     (i_lite_awaddr),
    .i_wvalid     (i_lite_wvalid),
    .o_wready     (o_lite_wready),
    .i_wdata      (i_lite_wdata),
    .i_wstrb      (i_lite_wstrb),
    .o_bvalid     (o_lite_bvalid),
    .i_bready     (i_lite_bready),
    .o_bresp      (o_lite_bresp),
    .i_arvalid    (i_lite_arvalid),
    .o_arready    (o_lite_arready),
    .i_araddr     (i_lite_araddr),
    .o_rvalid     (o_lite_rvalid),
    .i_rready     (i_lite_rready),
    .o_rdata      (o_lite_rdata),
    .o_rresp      (o_lite_rresp),
    .o_cfg        (cfg),
    .o_cmd        (cmd),
    .i_status     (status),
    .i_stat_ev    (stat_ev),
    .i_dev_count  (dev_count),
    .i_irq_ev     (irq_ev),
    .i_cmd_refused(cmd_refused),
    .i_err_valid  (err_valid),
    .o_err_ready  (err_ready),
    .i_err_rec    (err_rec),
    .i_err_lost   (err_lost),
    .i_fail_valid (fail_valid),
    .i_fail_rec   (fail_rec),
    .o_irq        (o_irq)
  );

  // ==========================================================================
  // Command start
  // ==========================================================================

  // A command is started only when no command that it could corrupt runs.
  // INIT waits for no command and is refused while any is busy, FLUSH and
  // DEALLOC are refused while INIT_BUSY is set or init starts in the same
  // write. A start of the last cycle counts as busy, because the busy flags
  // rise a cycle after their start.
  logic cmd_busy;
  logic init_active;
  cmd_t cmd_go_r;

  assign cmd_busy    = init_busy | flush_busy | dealloc_busy | (|cmd_go_r);
  assign init_active = init_busy | cmd_go_r.init;

  always_comb begin
    cmd_go         = '0;
    cmd_go.init    = cmd.init && !cmd_busy;
    cmd_go.flush   = cmd.flush && !cmd.init && !init_active;
    cmd_go.dealloc = cmd.dealloc && !cmd.init && !init_active;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_go_r <= '0;
    end else begin
      cmd_go_r <= cmd_go;
    end
  end

  // Refused commands. The flush and deallocate units also ignore a start
  // while their own busy flag is set, so those cases count as refused too.
  cmd_t cmd_taken;

  always_comb begin
    cmd_taken         = '0;
    cmd_taken.init    = cmd_go.init;
    cmd_taken.flush   = cmd_go.flush && !flush_busy;
    cmd_taken.dealloc = cmd_go.dealloc && !dealloc_busy;
  end

  assign cmd_refused = |(cmd & ~cmd_taken);

  always_comb begin
    status              = '0;
    status.init_done    = init_done;
    status.init_busy    = init_busy;
    status.flush_busy   = flush_busy;
    status.dealloc_busy = dealloc_busy;
    status.recomp_busy  = recomp_busy;
    status.stack_empty  = stack_empty;
    status.idle         = idle;
    status.parked       = parked;
    status.stack_depth  = stack_depth;
    status.free_chunks  = free_chunks;
    status.failed       = failed;
  end

  always_comb begin
    stat_ev               = '0;
    stat_ev.read_line     = stat_read;
    stat_ev.write_line    = stat_write;
    stat_ev.desc_hit      = stat_hit;
    stat_ev.desc_miss     = stat_miss;
    stat_ev.pf_issued     = stat_pf_issued;
    stat_ev.pf_useful     = stat_pf_useful;
    stat_ev.correction    = ev_corrected;
    stat_ev.uncorrectable = ev_uncorr;
    stat_ev.rh_request    = stat_rh_request;
    stat_ev.bg_slot       = stat_bg_slot;
  end

  always_comb begin
    irq_ev                   = '0;
    irq_ev[IRQ_INIT_DONE]    = ev_init_done;
    irq_ev[IRQ_FLUSH_DONE]   = flush_done;
    irq_ev[IRQ_DEALLOC_DONE] = ev_dealloc_done;
    irq_ev[IRQ_STACK_EMPTY]  = ev_stack_empty;
    irq_ev[IRQ_CORRECTED]    = ev_corrected;
    irq_ev[IRQ_UNCORR]       = ev_uncorr;
    irq_ev[IRQ_DEV_FAILED]   = ev_dev_failed;
  end

  // ==========================================================================
  // Host port
  // ==========================================================================

  mcc_host_port #(
    .TRACKERS (TRACKERS)
  ) u_host_port (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_awvalid           (i_host_awvalid),
    .o_awready           (o_host_awready),
    .i_awid              (i_host_awid),
    .i_awaddr            (i_host_awaddr),
    .i_awlen             (i_host_awlen),
    .i_awsize            (i_host_awsize),
    .i_awburst           (i_host_awburst),
    .i_wvalid            (i_host_wvalid),
    .o_wready            (o_host_wready),
    .i_wdata             (i_host_wdata),
    .i_wstrb             (i_host_wstrb),
    .i_wlast             (i_host_wlast),
    .o_bvalid            (o_host_bvalid),
    .i_bready            (i_host_bready),
    .o_bid               (o_host_bid),
    .o_bresp             (o_host_bresp),
    .i_arvalid           (i_host_arvalid),
    .o_arready           (o_host_arready),
    .i_arid              (i_host_arid),
    .i_araddr            (i_host_araddr),
    .i_arlen             (i_host_arlen),
    .i_arsize            (i_host_arsize),
    .i_arburst           (i_host_arburst),
    .o_rvalid            (o_host_rvalid),
    .i_rready            (i_host_rready),
    .o_rid               (o_host_rid),
    .o_rdata             (o_host_rdata),
    .o_rresp             (o_host_rresp),
    .o_rlast             (o_host_rlast),
    .o_req_valid         (hreq_valid),
    .i_read_ready        (hreq_read_ready),
    .i_write_ready       (hreq_write_ready),
    .o_req               (hreq),
    .o_req_wdata         (hreq_wdata),
    .o_req_wstrb         (hreq_wstrb),
    .i_alloc_slot        (alloc_slot),
    .i_write_ok          (write_ok),
    .i_ret_valid         (ret_valid),
    .i_ret_slot          (ret_slot),
    .i_ret_data          (ret_data),
    .i_ret_resp          (ret_resp),
    .i_ret_to_host       (ret_to_host),
    .i_land_valid        (land_valid),
    .i_land_slot         (land_slot),
    .i_land_data         (land_data),
    .i_mrg_rd_valid      (rb_valid),
    .o_mrg_rd_ready      (rb_ready),
    .i_mrg_rd_slot       (rb_slot),
    .o_mrg_rd_data_valid (rb_data_valid),
    .o_mrg_rd_data       (rb_data),
    .i_wdone_valid       (wdone_valid),
    .i_wdone_slot        (wdone_slot),
    .i_wdone_resp        (wdone_resp),
    .o_rsent_valid       (rsent_valid),
    .o_rsent_slot        (rsent_slot),
    .i_hold              (hold | dealloc_busy),
    .i_init_done         (init_done & cfg.enable),
    .i_capacity          (cfg.capacity)
  );

  // ==========================================================================
  // Tracker pool
  // ==========================================================================

  mcc_tracker_pool #(
    .TRACKERS (TRACKERS)
  ) u_tracker_pool (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_now            (now_r),
    .i_req_valid      (hreq_valid),
    .o_read_ready     (hreq_read_ready),
    .o_write_ready    (hreq_write_ready),
    .i_req            (hreq),
    .i_req_wdata      (hreq_wdata),
    .i_req_wstrb      (hreq_wstrb),
    .o_alloc_slot     (alloc_slot),
    .o_write_ok       (write_ok),
    .o_pipe_valid     (pipe_valid),
    .i_pipe_ready     (pipe_ready),
    .o_pipe_req       (pipe_req),
    .i_pipe_write_room(pipe_write_room),
    .i_bop_valid      (bop_valid),
    .i_bop            (bop),
    .i_bop_mask       (bop_mask),
    .o_scrub_held     (scrub_held),
    .o_ds_valid       (ds_valid[REQ_LINE]),
    .i_ds_ready       (ds_ready[REQ_LINE]),
    .o_ds_req         (ds_req[REQ_LINE]),
    .o_ds_mask        (ds_mask[REQ_LINE]),
    .i_rsp_valid      (rsp_valid),
    .i_rsp            (rsp),
    .i_rsp_data       (rsp_data),
    .o_rsp_hold       (rsp_hold),
    .o_ret_valid      (ret_valid),
    .o_ret_slot       (ret_slot),
    .o_ret_data       (ret_data),
    .o_ret_resp       (ret_resp),
    .o_ret_to_host    (ret_to_host),
    .o_grp_valid      (grp_valid),
    .i_grp_ready      (grp_ready),
    .o_grp            (grp),
    .i_wbuf_re        (wbuf_re),
    .i_wbuf_slot      (wbuf_slot),
    .o_wbuf_data      (wbuf_data),
    .o_wbuf_strb      (wbuf_strb),
    .i_bw_done_valid  (bw_done_valid),
    .o_bw_done_ready  (bw_done_ready),
    .i_bw_done_slot   (bw_done_slot),
    .i_bw_done_resp   (bw_done_resp),
    .i_bw_brel_valid  (bw_brel_valid),
    .i_bw_brel_slot   (bw_brel_slot),
    .i_mark_seg       (mark_busy_seg),
    .i_mark_sburst    (mark_busy_sburst),
    .o_mark_busy_gran (mark_busy_gran),
    .i_mark_done      (mark_done),
    .i_mark_done_burst(mark_done_burst),
    .i_mark_done_gran (mark_done_gran),
    .o_mrg_pend_valid (mrg_pend_valid),
    .o_mrg_pend_slot  (mrg_pend_slot),
    .i_mrg_take       (mrg_take),
    .i_mrg_valid      (mrg_valid),
    .o_mrg_ready      (mrg_ready),
    .i_mrg_slot       (mrg_slot),
    .i_mrg_data       (mrg_data),
    .i_rsent_valid    (rsent_valid),
    .i_rsent_slot     (rsent_slot),
    .o_wdone_valid    (wdone_valid),
    .o_wdone_slot     (wdone_slot),
    .o_wdone_resp     (wdone_resp),
    .i_unpark         (unpark),
    .i_unpark_seg     (unpark_seg),
    .i_unpark_other   (unpark_other),
    .o_parked         (parked),
    .i_seg_query      (seg_query),
    .o_seg_busy       (seg_busy),
    .o_seg_demand     (seg_demand),
    .i_recomp_write   (recomp_write),
    .i_rc_drop        (rc_drop),
    .i_rc_drop_slot   (rc_drop_slot),
    .o_wish_valid     (wish_valid),
    .i_wish_ready     (wish_ready),
    .o_wish_seg       (wish_seg),
    .o_park_wait      (park_wait),
    .o_park_wait_age  (park_wait_age),
    .o_scrub_wait     (scrub_wait),
    .o_scrub_wait_age (scrub_wait_age),
    .o_idle           (idle),
    .o_quiesced       (quiesced),
    .o_init_quiet     (init_quiet),
    .o_err_valid      (err_valid[1]),
    .i_err_ready      (err_ready[1]),
    .o_err_rec        (err_rec[1]),
    .o_err_lost       (tp_err_lost),
    .o_stat_read      (stat_read),
    .o_stat_write     (stat_write)
  );

  assign ds_wdata[REQ_LINE] = '0;

  // The other requesters' masks leave with their requests
  assign ds_mask[REQ_BW]    = {ds_req[REQ_BW].ignore, ds_req[REQ_BW].hole, ds_req[REQ_BW].poison};
  assign ds_mask[REQ_DESC]  = {ds_req[REQ_DESC].ignore, ds_req[REQ_DESC].hole, ds_req[REQ_DESC].poison};
  assign ds_mask[REQ_SPACE] = {ds_req[REQ_SPACE].ignore, ds_req[REQ_SPACE].hole,
                               ds_req[REQ_SPACE].poison};
  assign ds_mask[REQ_SCRUB] = {ds_req[REQ_SCRUB].ignore, ds_req[REQ_SCRUB].hole,
                               ds_req[REQ_SCRUB].poison};

  // ==========================================================================
  // Descriptor cache and placement pipeline
  // ==========================================================================

  mcc_desc_cache #(
    .DESC_ENTRIES (DESC_ENTRIES),
    .TRACKERS     (TRACKERS),
    .PREFETCH_EN  (PREFETCH_EN)
  ) u_desc_cache (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_now            (now_r),
    .i_cfg            (cfg),
    .i_init           (init_clear),
    .i_init_busy      (init_busy),
    .i_init_hold      (init_hold),
    .i_init_quiet     (init_quiet),
    .o_init_idle      (init_idle),
    .i_flush          (cmd_go.flush),
    .i_quiesced       (quiesced),
    .o_flush_busy     (flush_busy),
    .o_flush_done     (flush_done),
    .o_hold           (hold),
    .i_req_valid      (pipe_valid),
    .o_req_ready      (pipe_ready),
    .i_req            (pipe_req),
    .o_write_room     (pipe_write_room),
    .i_bg_valid       (bg_valid),
    .o_bg_ready       (bg_ready),
    .i_bg_req         (bg_req),
    .i_bg_desc        (bg_desc),
    .o_bop_valid      (bop_valid),
    .o_bop            (bop),
    .o_bop_mask       (bop_mask),
    .o_scrub_looked   (scrub_looked),
    .o_lock_valid     (lock_valid),
    .o_lock_seg       (lock_seg),
    .o_lock_desc      (lock_desc),
    .o_rc_valid       (rc_valid),
    .i_rc_ready       (rc_ready),
    .o_rc_seg         (rc_seg),
    .o_rc_write       (rc_write),
    .o_rc_grow        (rc_grow),
    .o_rc_drop        (rc_drop),
    .o_rc_drop_slot   (rc_drop_slot),
    .o_hole_valid     (hole_valid),
    .o_hole_seg       (hole_seg),
    .o_dealloc_retired   (dealloc_retired),
    .o_recomp_demand     (recomp_demand),
    .o_recomp_demand_age (recomp_demand_age),
    .i_mark_valid     (mark_valid),
    .o_mark_ready     (mark_ready),
    .i_mark_seg       (mark_seg),
    .i_mark_sburst    (mark_sburst),
    .i_mark_gran      (mark_gran),
    .i_mark_burst     (mark_burst),
    .o_mark_done      (mark_done),
    .o_mark_done_burst(mark_done_burst),
    .o_mark_done_gran (mark_done_gran),
    .o_mark_busy_seg  (mark_busy_seg),
    .o_mark_busy_sburst(mark_busy_sburst),
    .i_mark_busy_gran (mark_busy_gran),
    .i_stk_valid      (stk_valid),
    .i_stk_chunk      (stk_chunk),
    .i_stk_next_valid (stk_next_valid),
    .i_stk_next_chunk (stk_next_chunk),
    .o_stk_pop        (stk_pop),
    .o_free_valid     (free_valid),
    .i_free_ready     (free_ready),
    .o_free_chunk     (free_chunk),
    .o_ds_valid       (ds_valid[REQ_DESC]),
    .i_ds_ready       (ds_ready[REQ_DESC]),
    .o_ds_req         (ds_req[REQ_DESC]),
    .o_ds_wdata       (ds_wdata[REQ_DESC]),
    .i_rsp_valid      (rsp_valid),
    .i_rsp            (rsp),
    .i_rsp_data       (rsp_data),
    .o_demand_valid   (demand_valid),
    .o_demand_seg     (demand_seg),
    .i_pf_valid       (pf_valid),
    .o_pf_ready       (pf_ready),
    .i_pf_seg         (pf_seg),
    .o_pf_late        (pf_late),
    .o_err_valid      (err_valid[2]),
    .i_err_ready      (err_ready[2]),
    .o_err_rec        (err_rec[2]),
    .o_stat_hit       (stat_hit),
    .o_stat_miss      (stat_miss),
    .o_stat_pf_issued (stat_pf_issued),
    .o_stat_pf_useful (stat_pf_useful)
  );

  // ==========================================================================
  // Burst writer
  // ==========================================================================

  mcc_burst_writer #(
    .TRACKERS (TRACKERS)
  ) u_burst_writer (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_grp_valid      (grp_valid),
    .o_grp_ready      (grp_ready),
    .i_grp            (grp),
    .o_wbuf_re        (wbuf_re),
    .o_wbuf_slot      (wbuf_slot),
    .i_wbuf_data      (wbuf_data),
    .i_wbuf_strb      (wbuf_strb),
    .o_ds_valid       (ds_valid[REQ_BW]),
    .i_ds_ready       (ds_ready[REQ_BW]),
    .o_ds_req         (ds_req[REQ_BW]),
    .o_ds_wdata       (ds_wdata[REQ_BW]),
    .i_rsp_valid      (rsp_valid),
    .i_rsp            (rsp),
    .i_rsp_data       (rsp_data),
    .o_land_valid     (land_valid),
    .o_land_slot      (land_slot),
    .o_land_data      (land_data),
    .o_done_valid     (bw_done_valid),
    .i_done_ready     (bw_done_ready),
    .o_done_slot      (bw_done_slot),
    .o_done_resp      (bw_done_resp),
    .o_brel_valid     (bw_brel_valid),
    .o_brel_slot      (bw_brel_slot),
    .o_mark_valid     (mark_valid),
    .i_mark_ready     (mark_ready),
    .o_mark_seg       (mark_seg),
    .o_mark_sburst    (mark_sburst),
    .o_mark_gran      (mark_gran),
    .o_mark_burst     (mark_burst),
    .i_mark_done      (mark_done),
    .i_mrg_pend_valid (mrg_pend_valid),
    .i_mrg_pend_slot  (mrg_pend_slot),
    .o_mrg_take       (mrg_take),
    .o_rb_valid       (rb_valid),
    .i_rb_ready       (rb_ready),
    .o_rb_slot        (rb_slot),
    .i_rb_data_valid  (rb_data_valid),
    .i_rb_data        (rb_data),
    .o_mrg_valid      (mrg_valid),
    .i_mrg_ready      (mrg_ready),
    .o_mrg_slot       (mrg_slot),
    .o_mrg_data       (mrg_data)
  );

  // ==========================================================================
  // Space manager
  // ==========================================================================

  mcc_space_mgr #(
    .TRACKERS (TRACKERS)
  ) u_space_mgr (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_now             (now_r),
    .i_cfg             (cfg),
    .i_init            (cmd_go.init),
    .i_init_idle       (init_idle),
    .o_init_hold       (init_hold),
    .o_init_clear      (init_clear),
    .i_dealloc         (cmd_go.dealloc),
    .i_dealloc_retired (dealloc_retired),
    .i_pause           (flush_busy),
    .o_stk_valid       (stk_valid),
    .o_stk_chunk       (stk_chunk),
    .o_stk_next_valid  (stk_next_valid),
    .o_stk_next_chunk  (stk_next_chunk),
    .i_stk_pop         (stk_pop),
    .i_free_valid      (free_valid),
    .o_free_ready      (free_ready),
    .i_free_chunk      (free_chunk),
    .o_bg_valid        (bg_valid[0]),
    .i_bg_ready        (bg_ready[0]),
    .o_bg_req          (bg_req[0]),
    .o_bg_desc         (bg_desc),
    .i_lock_valid      (lock_valid),
    .i_lock_seg        (lock_seg),
    .i_lock_desc       (lock_desc),
    .i_rc_valid        (rc_valid),
    .o_rc_ready        (rc_ready),
    .i_rc_seg          (rc_seg),
    .i_rc_write        (rc_write),
    .i_rc_grow         (rc_grow),
    .i_wish_valid      (wish_valid),
    .o_wish_ready      (wish_ready),
    .i_wish_seg        (wish_seg),
    .o_recomp_write    (recomp_write),
    .o_seg_query       (seg_query),
    .i_seg_busy        (seg_busy),
    .i_seg_demand      (seg_demand),
    .i_recomp_demand     (recomp_demand),
    .i_recomp_demand_age (recomp_demand_age),
    .i_park_wait       (park_wait),
    .i_park_wait_age   (park_wait_age),
    .o_promote         (promote_recomp),
    .o_promote_age     (promote_recomp_age),
    .i_hole_valid      (hole_valid),
    .i_hole_seg        (hole_seg),
    .o_unpark          (unpark),
    .o_unpark_seg      (unpark_seg),
    .o_unpark_other    (unpark_other),
    .o_ds_valid        (ds_valid[REQ_SPACE]),
    .i_ds_ready        (ds_ready[REQ_SPACE]),
    .o_ds_req          (ds_req[REQ_SPACE]),
    .o_ds_wdata        (ds_wdata[REQ_SPACE]),
    .i_rsp_valid       (rsp_valid),
    .i_rsp             (rsp),
    .i_rsp_data        (rsp_data),
    .o_init_done       (init_done),
    .o_init_busy       (init_busy),
    .o_dealloc_busy    (dealloc_busy),
    .o_recomp_busy     (recomp_busy),
    .o_stack_empty     (stack_empty),
    .o_stack_depth     (stack_depth),
    .o_free_chunks     (free_chunks),
    .o_ev_init_done    (ev_init_done),
    .o_ev_dealloc_done (ev_dealloc_done),
    .o_ev_stack_empty  (ev_stack_empty),
    .o_err_valid       (err_valid[3]),
    .i_err_ready       (err_ready[3]),
    .o_err_rec         (err_rec[3])
  );

  // ==========================================================================
  // Downstream arbiter, codec and row-hammer tracker
  // ==========================================================================

  mcc_mem_arbiter #(
    .ROWHAMMER_EN (ROWHAMMER_EN),
    .REQUESTERS   (REQUESTERS)
  ) u_mem_arbiter (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_now             (now_r),
    .i_cfg             (cfg),
    .i_req_valid       (ds_valid),
    .o_req_ready       (ds_ready),
    .i_req             (ds_req),
    .i_req_mask        (ds_mask),
    .i_req_wdata       (ds_wdata),
    .i_promote_recomp     (promote_recomp),
    .i_promote_recomp_age (promote_recomp_age),
    .i_promote_scrub      (scrub_wait),
    .i_promote_scrub_age  (scrub_wait_age),
    .i_rsp_hold        (rsp_hold),
    .o_rsp_valid       (rsp_valid),
    .o_rsp             (rsp),
    .o_rsp_data        (rsp_data),
    .o_awvalid         (o_mem_awvalid),
    .i_awready         (i_mem_awready),
    .o_awid            (o_mem_awid),
    .o_awaddr          (o_mem_awaddr),
    .o_awlen           (o_mem_awlen),
    .o_awsize          (o_mem_awsize),
    .o_awburst         (o_mem_awburst),
    .o_wvalid          (o_mem_wvalid),
    .i_wready          (i_mem_wready),
    .o_wdata           (o_mem_wdata),
    .o_wstrb           (o_mem_wstrb),
    .o_wuser           (o_mem_wuser),
    .o_wlast           (o_mem_wlast),
    .i_bvalid          (i_mem_bvalid),
    .o_bready          (o_mem_bready),
    .i_bid             (i_mem_bid),
    .i_bresp           (i_mem_bresp),
    .o_arvalid         (o_mem_arvalid),
    .i_arready         (i_mem_arready),
    .o_arid            (o_mem_arid),
    .o_araddr          (o_mem_araddr),
    .o_arlen           (o_mem_arlen),
    .o_arsize          (o_mem_arsize),
    .o_arburst         (o_mem_arburst),
    .i_rvalid          (i_mem_rvalid),
    .o_rready          (o_mem_rready),
    .i_rid             (i_mem_rid),
    .i_rdata           (i_mem_rdata),
    .i_ruser           (i_mem_ruser),
    .i_rresp           (i_mem_rresp),
    .i_rlast           (i_mem_rlast),
    .o_nrr_valid       (o_nrr_valid),
    .i_nrr_ready       (i_nrr_ready),
    .o_nrr_subch       (o_nrr_subch),
    .o_nrr_rank        (o_nrr_rank),
    .o_nrr_bank        (o_nrr_bank),
    .o_nrr_row         (o_nrr_row),
    .o_dev_count       (dev_count),
    .o_failed          (failed),
    .o_ev_dev_failed   (ev_dev_failed),
    .o_ev_corrected    (ev_corrected),
    .o_ev_uncorr       (ev_uncorr),
    .o_err_valid       (err_valid[0]),
    .o_err_rec         (err_rec[0]),
    .o_fail_valid      (fail_valid),
    .o_fail_rec        (fail_rec),
    .o_stat_bg_slot    (stat_bg_slot),
    .o_stat_rh_request (stat_rh_request)
  );

  // ==========================================================================
  // Build options
  // ==========================================================================

  if (SCRUB_EN) begin : g_scrub
    mcc_scrubber #(
      .TRACKERS (TRACKERS)
    ) u_scrubber (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_now       (now_r),
      .i_cfg       (cfg),
      .i_pause     (flush_busy | init_busy | dealloc_busy),
      .i_init_done (init_done),
      .o_ds_valid  (ds_valid[REQ_SCRUB]),
      .i_ds_ready  (ds_ready[REQ_SCRUB]),
      .o_ds_req    (ds_req[REQ_SCRUB]),
      .i_rsp_valid (rsp_valid),
      .i_rsp       (rsp),
      .i_rsp_data  (rsp_data),
      .o_bg_valid  (bg_valid[1]),
      .i_bg_ready  (bg_ready[1]),
      .o_bg_req    (bg_req[1]),
      .i_fix_looked(scrub_looked),
      .i_fix_held  (scrub_held),
      .o_err_valid (err_valid[4]),
      .i_err_ready (err_ready[4]),
      .o_err_rec   (err_rec[4])
    );
  end else begin : g_no_scrub
    assign ds_valid[REQ_SCRUB] = 1'b0;
    assign ds_req[REQ_SCRUB]   = '0;
    assign bg_valid[1]         = 1'b0;
    assign bg_req[1]           = '0;
    assign err_valid[4]        = 1'b0;
    assign err_rec[4]          = '0;

    logic unused_scrub;

    assign unused_scrub = bg_ready[1] | ds_ready[REQ_SCRUB] | scrub_looked | scrub_held;
  end

  assign ds_wdata[REQ_SCRUB] = '0;

  if (PREFETCH_EN) begin : g_prefetch
    mcc_desc_prefetch u_desc_prefetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_demand_valid (demand_valid),
      .i_demand_seg   (demand_seg),
      .i_late         (pf_late),
      .o_pf_valid     (pf_valid),
      .i_pf_ready     (pf_ready),
      .o_pf_seg       (pf_seg)
    );
  end else begin : g_no_prefetch
    assign pf_valid = 1'b0;
    assign pf_seg   = '0;

    logic unused_prefetch;

    assign unused_prefetch = demand_valid | (|demand_seg) | pf_ready | pf_late;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_go.init |-> !init_busy && !flush_busy && !dealloc_busy && !cmd_go.flush && !cmd_go.dealloc);
  a_no_cmd_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_busy |-> !cmd_go.flush && !cmd_go.dealloc);
  a_init_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd.init && (flush_busy || dealloc_busy) |=> !init_busy);
  a_flush_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_taken.flush |=> flush_busy);
  a_flush_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cmd_taken.flush && !flush_busy |=> !flush_busy);
  a_dealloc_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_taken.dealloc |=> dealloc_busy);
  a_dealloc_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !cmd_taken.dealloc && !dealloc_busy |=> !dealloc_busy);
`endif

endmodule
