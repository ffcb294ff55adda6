// ============================================================================
// mcc_burst_writer.sv : write groups, read-modify-write and partial merge
// ============================================================================

module mcc_burst_writer
  import mcc_pkg::*;
  import mcc_bw_pkg::*;
#(
  parameter  int TRACKERS = 128,
  localparam int HSLOT_W  = $clog2(TRACKERS)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Sealed groups and scrub rewrites, taken in every cycle after reset
  input  logic                    i_grp_valid,
  output logic                    o_grp_ready,
  input  group_t                  i_grp,

  // Write line buffer, data one cycle after o_wbuf_re
  output logic                    o_wbuf_re,
  output logic [HSLOT_W-1:0]      o_wbuf_slot,
  input  logic [HOST_DATA_W-1:0]  i_wbuf_data,
  input  logic [HOST_STRB_W-1:0]  i_wbuf_strb,

  // Downstream reads and writes (TAG_RMW, index is the first slot)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  output logic [DS_DATA_W-1:0]    o_ds_wdata,
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Corrected burst of a read-modify-write into the first slot's read-side
  // line buffer, two cycles after its response like a decompressed line
  output logic                    o_land_valid,
  output logic [HSLOT_W-1:0]      o_land_slot,
  output logic [DS_DATA_W-1:0]    o_land_data,

  // Member completions, one per cycle, and burst release by group leader
  output logic                    o_done_valid,
  input  logic                    i_done_ready,
  output logic [SLOT_W-1:0]       o_done_slot,
  output logic [1:0]              o_done_resp,
  output logic                    o_brel_valid,
  output logic [SLOT_W-1:0]       o_brel_slot,

  // Poison marks, done pulses in request order
  output logic                    o_mark_valid,
  input  logic                    i_mark_ready,
  output logic [SEG_W-1:0]        o_mark_seg,
  output logic [SBURST_W-1:0]     o_mark_sburst,
  output logic [GRANULES-1:0]     o_mark_gran,
  output logic [BURST_ADDR_W-1:0] o_mark_burst,
  input  logic                    i_mark_done,

  // Partial-write merge
  input  logic                    i_mrg_pend_valid,
  input  logic [HSLOT_W-1:0]      i_mrg_pend_slot,
  output logic                    o_mrg_take,

  // Read-side line buffer reads: merge old lines and landed bursts, in order
  output logic                    o_rb_valid,
  input  logic                    i_rb_ready,
  output logic [HSLOT_W-1:0]      o_rb_slot,
  input  logic                    i_rb_data_valid,
  input  logic [HOST_DATA_W-1:0]  i_rb_data,

  // Merged line to the tracker pool
  output logic                    o_mrg_valid,
  input  logic                    i_mrg_ready,
  output logic [HSLOT_W-1:0]      o_mrg_slot,
  output logic [HOST_DATA_W-1:0]  o_mrg_data
);

  // One group per first slot, and the scrub rewrite at index TRACKERS
  localparam int GROUPS = TRACKERS + 1;
  localparam int GIDX_W = $clog2(GROUPS);

  localparam logic [GIDX_W-1:0] SCRUB_IDX  = GIDX_W'(TRACKERS);
  localparam logic [SLOT_W-1:0] SLOT_SCRUB = SLOT_W'(TRACKERS + RSV_SCRUB);

  function automatic logic [DS_DATA_W-1:0] gran_expand(input logic [GRANULES-1:0] mask);
    for (int g = 0; g < GRANULES; g++) begin
      gran_expand[GRAN_BITS*g+:GRAN_BITS] = {GRAN_BITS{mask[g]}};
    end
  endfunction

  // Group index of a downstream tag: the first slot, or the scrub entry
  function automatic logic [GIDX_W-1:0] tag_gidx(input logic [TAG_IDX_W-1:0] index);
    tag_gidx = (SLOT_W'(index) == SLOT_SCRUB) ? SCRUB_IDX : GIDX_W'(index[HSLOT_W-1:0]);
  endfunction

  function automatic logic [SLOT_W-1:0] gidx_slot(input logic [GIDX_W-1:0] gidx);
    gidx_slot = (gidx == SCRUB_IDX) ? SLOT_SCRUB : SLOT_W'(gidx);
  endfunction

  // ==========================================================================
  // Group acceptance
  // ==========================================================================

  logic                grp_fire;
  logic                grp_scrub;
  logic [GIDX_W-1:0]   grp_gidx;
  group_member_t       grp_member [GROUP_MAX];
  logic [GRANULES-1:0] grp_member_mask;
  logic [GRANULES-1:0] grp_keep;
  bw_rd_t              grp_rd;
  bw_bld_t             grp_bld;
  bw_mark_t            grp_mark;
  bw_done_t            grp_done;

  logic [GROUPS-1:0]   busy_r;
  logic                ds_load;
  logic                load_rd;

  logic                grp_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_ready_r <= 1'b0;
    end else begin
      grp_ready_r <= 1'b1;
    end
  end

  assign o_grp_ready = grp_ready_r;
  assign grp_fire    = i_grp_valid && o_grp_ready;
  assign grp_scrub   = (i_grp.count == '0);
  assign grp_gidx    = grp_scrub ? SCRUB_IDX : GIDX_W'(grp_member[0].slot[HSLOT_W-1:0]);

  always_comb begin
    grp_member_mask = '0;
    for (int m = 0; m < GROUP_MAX; m++) begin
      grp_member[m] = group_member_t'(i_grp.member[m]);
      if (4'(m) < i_grp.count) begin
        grp_member_mask |= gran_range(grp_member[m].gran, grp_member[m].size);
      end
    end
  end

  // A scrub rewrite keeps every granule as read; a group keeps its members
  // and the live granules of the lines around it, and zeroes the rest.
  assign grp_keep = grp_scrub ? '1 : (grp_member_mask | i_grp.live);

  // A scrub rewrite keeps its holes as read, so its read gives the decoder
  // the burst's hole mask. A group writes holes zero and ignores them.
  logic [GRANULES-1:0] scrub_hole_r;

  always_ff @(posedge i_clk) begin
    if (grp_fire && grp_scrub) begin
      scrub_hole_r <= ~i_grp.live;
    end
  end

  always_comb begin
    grp_rd.burst      = i_grp.burst;
    grp_rd.age        = i_grp.age;
    grp_rd.ignore     = i_grp.poison | ~grp_keep | grp_member_mask;

    grp_bld.burst     = i_grp.burst;
    grp_bld.age       = i_grp.age;
    grp_bld.keep      = grp_keep;
    grp_bld.nbr       = grp_keep & ~grp_member_mask;
    grp_bld.poison    = i_grp.poison;
    grp_bld.count     = i_grp.count;
    grp_bld.need_read = i_grp.need_read;
    grp_bld.member    = i_grp.member;

    grp_mark.seg      = i_grp.seg;
    grp_mark.sburst   = i_grp.sburst;
    grp_mark.burst    = i_grp.burst;

    grp_done.count    = i_grp.count;
    for (int m = 0; m < FOLLOWERS; m++) begin
      grp_done.slot[m] = grp_member[m+1].slot;
    end
  end

  // ==========================================================================
  // Write build state by first slot
  // ==========================================================================

  logic                bs_re;
  logic [GIDX_W-1:0]   bs_raddr;
  bw_bld_t             bs_rdata;
  logic [GRANULES-1:0] bad_rdata;

  logic                l1_valid_r;
  logic [GIDX_W-1:0]   l1_gidx_r;
  logic [GRANULES-1:0] l1_bad_r;

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_bld_t))
  ) u_bld_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (grp_fire),
    .i_waddr (grp_gidx),
    .i_wdata (grp_bld),
    .i_re    (bs_re),
    .i_raddr (bs_raddr),
    .o_rdata (bs_rdata)
  );

  // Bad granules of the landed burst
  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    (GRANULES)
  ) u_bad_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (l1_valid_r),
    .i_waddr (l1_gidx_r),
    .i_wdata (l1_bad_r),
    .i_re    (bs_re),
    .i_raddr (bs_raddr),
    .o_rdata (bad_rdata)
  );

  // ==========================================================================
  // Read queue and read stage
  // ==========================================================================

  logic              grp_read;
  logic              rs_valid;
  logic              rs_take;
  logic [GIDX_W-1:0] rs_gidx;
  bw_rd_t            rs_data;

  assign grp_read = grp_fire && i_grp.need_read;

  mcc_bw_read #(
    .TRACKERS (TRACKERS)
  ) u_read (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_grp_valid (grp_read),
    .i_grp_gidx  (grp_gidx),
    .i_grp_rd    (grp_rd),
    .o_valid     (rs_valid),
    .i_take      (rs_take),
    .o_gidx      (rs_gidx),
    .o_data      (rs_data),
    .i_busy      (busy_r)
  );

  // ==========================================================================
  // Read landing
  // ==========================================================================

  logic                 rd_rsp;
  logic                 b_rsp;
  logic [GIDX_W-1:0]    rsp_gidx;

  logic [DS_DATA_W-1:0] l1_data_r;
  logic                 l2_valid_r;
  logic [GIDX_W-1:0]    l2_gidx_r;
  logic [DS_DATA_W-1:0] l2_data_r;
  logic [DS_DATA_W-1:0] scrub_land_r;

  assign rd_rsp   = i_rsp_valid && (i_rsp.tag.kind == TAG_RMW) && !i_rsp.write;
  assign b_rsp    = i_rsp_valid && (i_rsp.tag.kind == TAG_RMW) && i_rsp.write;
  assign rsp_gidx = tag_gidx(i_rsp.tag.index);

  // Burst number and correction report are not needed here
  logic unused_rsp;
  assign unused_rsp = ^{i_rsp.burst, i_rsp.uncorr_checked, i_rsp.corrected, i_rsp.device};

  // The burst enters the read-side buffer two cycles after its response,
  // in the cycle in which a line response of that slot of the response
  // bus would leave the decompressor, so the two never write together.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
      l2_valid_r <= 1'b0;
    end else begin
      l1_valid_r <= rd_rsp;
      l2_valid_r <= l1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_rsp) begin
      l1_gidx_r <= rsp_gidx;
      l1_data_r <= i_rsp_data;
      l1_bad_r  <= i_rsp.bus_error ? '1 : (i_rsp.uncorr | i_rsp.poisoned);
    end
    if (l1_valid_r) begin
      l2_gidx_r <= l1_gidx_r;
      l2_data_r <= l1_data_r;
    end
    // The scrub slot has no read-side buffer entry
    if (l2_valid_r && l2_gidx_r == SCRUB_IDX) begin
      scrub_land_r <= l2_data_r;
    end
  end

  assign o_land_valid = l2_valid_r && (l2_gidx_r != SCRUB_IDX);
  assign o_land_slot  = l2_gidx_r[HSLOT_W-1:0];
  assign o_land_data  = l2_data_r;

  // ==========================================================================
  // Build pick and write build
  // ==========================================================================

  logic                 grp_build;
  logic                 w_complete;
  logic                 w_wr_load;
  logic [GIDX_W-1:0]    w_gidx;
  logic [DS_DATA_W-1:0] asm_data;

  logic                 mrg_wbuf_re;
  logic [HSLOT_W-1:0]   mrg_wbuf_slot;
  logic                 mrg_rb_valid;
  logic [HSLOT_W-1:0]   mrg_rb_slot;
  logic                 mrg_rb_ready;
  logic                 mrg_rb_data_valid;

  assign grp_build = grp_fire && !i_grp.need_read;

  mcc_bw_build #(
    .TRACKERS (TRACKERS)
  ) u_build (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_grp_valid         (grp_build),
    .i_grp_gidx          (grp_gidx),
    .i_land_valid        (l2_valid_r),
    .i_land_gidx         (l2_gidx_r),
    .i_scrub_land        (scrub_land_r),
    .o_pick              (bs_re),
    .o_pick_gidx         (bs_raddr),
    .i_bld               (bs_rdata),
    .o_complete          (w_complete),
    .i_wr_load           (w_wr_load),
    .o_gidx              (w_gidx),
    .o_asm               (asm_data),
    .i_mrg_wbuf_re       (mrg_wbuf_re),
    .i_mrg_wbuf_slot     (mrg_wbuf_slot),
    .o_wbuf_re           (o_wbuf_re),
    .o_wbuf_slot         (o_wbuf_slot),
    .i_wbuf_data         (i_wbuf_data),
    .i_mrg_rb_valid      (mrg_rb_valid),
    .i_mrg_rb_slot       (mrg_rb_slot),
    .o_mrg_rb_ready      (mrg_rb_ready),
    .o_mrg_rb_data_valid (mrg_rb_data_valid),
    .o_rb_valid          (o_rb_valid),
    .i_rb_ready          (i_rb_ready),
    .o_rb_slot           (o_rb_slot),
    .i_rb_data_valid     (i_rb_data_valid),
    .i_rb_data           (i_rb_data),
    .i_busy              (busy_r)
  );

  // ==========================================================================
  // Downstream issue: reads and built writes, alternating
  // ==========================================================================

  logic                 ds_valid_r;
  ds_req_t              ds_req_r;
  logic [DS_DATA_W-1:0] ds_wdata_r;
  logic                 wr_want;
  logic                 ds_turn_r;

  assign wr_want   = w_complete;
  assign ds_load   = (rs_valid || wr_want) && (!ds_valid_r || i_ds_ready);
  assign load_rd   = rs_valid && (!wr_want || !ds_turn_r);
  assign rs_take   = ds_load && load_rd;
  assign w_wr_load = ds_load && !load_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_valid_r <= 1'b0;
      ds_turn_r  <= 1'b0;
    end else begin
      if (ds_load) begin
        ds_valid_r <= 1'b1;
        ds_turn_r  <= load_rd;
      end else if (i_ds_ready) begin
        ds_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r           <= '0;
      ds_req_r.tag.kind  <= TAG_RMW;
      if (load_rd) begin
        ds_req_r.write      <= 1'b0;
        ds_req_r.burst      <= rs_data.burst;
        ds_req_r.tag.index  <= TAG_IDX_W'(gidx_slot(rs_gidx));
        ds_req_r.background <= (rs_gidx == SCRUB_IDX);
        ds_req_r.age        <= rs_data.age;
        ds_req_r.ignore     <= rs_data.ignore;
        ds_req_r.hole       <= (rs_gidx == SCRUB_IDX) ? scrub_hole_r : '0;
        ds_wdata_r          <= '0;
      end else begin
        ds_req_r.write      <= 1'b1;
        ds_req_r.burst      <= bs_rdata.burst;
        ds_req_r.tag.index  <= TAG_IDX_W'(gidx_slot(w_gidx));
        ds_req_r.background <= (w_gidx == SCRUB_IDX);
        ds_req_r.age        <= bs_rdata.age;
        // Live neighbours that failed the read are written poisoned
        ds_req_r.poison     <= bs_rdata.poison
                               | (bs_rdata.need_read ? (bs_rdata.nbr & bad_rdata) : '0);
        // Granules outside the keep mask are written as zero
        ds_wdata_r          <= asm_data & gran_expand(bs_rdata.keep);
      end
    end
  end

  // The write leaves its own register, so the next group builds meanwhile
  assign o_ds_valid = ds_valid_r;
  assign o_ds_req   = ds_req_r;
  assign o_ds_wdata = ds_wdata_r;

  // ==========================================================================
  // Poison marks
  // ==========================================================================

  logic [GRANULES-1:0] grp_scope;
  logic [GROUPS-1:0]   mark_busy;

  assign grp_scope = i_grp.live & ~i_grp.poison;

  mcc_bw_mark #(
    .TRACKERS (TRACKERS)
  ) u_mark (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_grp_valid   (grp_fire),
    .i_grp_gidx    (grp_gidx),
    .i_grp_mark    (grp_mark),
    .i_grp_scope   (grp_scope),
    .i_rsp_valid   (rd_rsp),
    .i_rsp_gidx    (rsp_gidx),
    .i_land_valid  (l1_valid_r),
    .i_land_gidx   (l1_gidx_r),
    .i_land_bad    (l1_bad_r),
    .o_mark_valid  (o_mark_valid),
    .i_mark_ready  (i_mark_ready),
    .o_mark_seg    (o_mark_seg),
    .o_mark_sburst (o_mark_sburst),
    .o_mark_gran   (o_mark_gran),
    .o_mark_burst  (o_mark_burst),
    .i_mark_done   (i_mark_done),
    .o_busy        (mark_busy),
    .i_busy        (busy_r)
  );

  // ==========================================================================
  // Completions after the B
  // ==========================================================================

  logic              release_grp;
  logic [GIDX_W-1:0] release_gidx;

  mcc_bw_done #(
    .TRACKERS (TRACKERS)
  ) u_done (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_grp_valid    (grp_fire),
    .i_grp_gidx     (grp_gidx),
    .i_grp_done     (grp_done),
    .i_b_valid      (b_rsp),
    .i_b_gidx       (rsp_gidx),
    .i_b_err        (i_rsp.bus_error),
    .i_mark_busy    (mark_busy),
    .o_done_valid   (o_done_valid),
    .i_done_ready   (i_done_ready),
    .o_done_slot    (o_done_slot),
    .o_done_resp    (o_done_resp),
    .o_brel_valid   (o_brel_valid),
    .o_brel_slot    (o_brel_slot),
    .o_release      (release_grp),
    .o_release_gidx (release_gidx),
    .i_busy         (busy_r)
  );

  // ==========================================================================
  // Group occupancy
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (release_grp) begin
        busy_r[release_gidx] <= 1'b0;
      end
      if (grp_fire) begin
        busy_r[grp_gidx] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Partial-write merge
  // ==========================================================================

  mcc_bw_merge #(
    .TRACKERS (TRACKERS)
  ) u_merge (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pend_valid    (i_mrg_pend_valid),
    .i_pend_slot     (i_mrg_pend_slot),
    .o_take          (o_mrg_take),
    .o_wbuf_re       (mrg_wbuf_re),
    .o_wbuf_slot     (mrg_wbuf_slot),
    .i_wbuf_data     (i_wbuf_data),
    .i_wbuf_strb     (i_wbuf_strb),
    .o_rb_valid      (mrg_rb_valid),
    .i_rb_ready      (mrg_rb_ready),
    .o_rb_slot       (mrg_rb_slot),
    .i_rb_data_valid (mrg_rb_data_valid),
    .i_rb_data       (i_rb_data),
    .o_mrg_valid     (o_mrg_valid),
    .i_mrg_ready     (i_mrg_ready),
    .o_mrg_slot      (o_mrg_slot),
    .o_mrg_data      (o_mrg_data)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TAG_IDX_W >= SLOT_W && GIDX_W <= SLOT_W)
    else $error("mcc_burst_writer: the tag index must hold a slot");
  end

  // Reads and writes sent and not yet answered, per group
  logic [GROUPS-1:0] rd_wait_r;
  logic [GROUPS-1:0] wr_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r <= '0;
      wr_wait_r <= '0;
    end else begin
      if (ds_load && load_rd) begin
        rd_wait_r[rs_gidx] <= 1'b1;
      end
      if (rd_rsp) begin
        rd_wait_r[rsp_gidx] <= 1'b0;
      end
      if (ds_load && !load_rd) begin
        wr_wait_r[w_gidx] <= 1'b1;
      end
      if (b_rsp) begin
        wr_wait_r[rsp_gidx] <= 1'b0;
      end
    end
  end

  a_grp_always_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> o_grp_ready);

  a_grp_slot_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grp_fire |-> !busy_r[grp_gidx]);

  a_grp_leader_host : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grp_fire && !grp_scrub |-> grp_member[0].slot < SLOT_W'(TRACKERS));

  a_ds_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(o_ds_req) && $stable(o_ds_wdata));

  a_grp_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grp_valid |-> i_grp.count <= 4'(GROUP_MAX));

  a_scrub_reads : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grp_valid && (i_grp.count == '0) |-> i_grp.need_read);

  a_rsp_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_rsp |-> busy_r[rsp_gidx] && rd_wait_r[rsp_gidx]);

  a_b_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_rsp |-> busy_r[rsp_gidx] && wr_wait_r[rsp_gidx] && !rd_wait_r[rsp_gidx]);

  a_issue_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ds_load |-> (load_rd ? busy_r[rs_gidx] : busy_r[w_gidx]));

  a_build_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bs_re |-> busy_r[bs_raddr] && !rd_wait_r[bs_raddr]);

  a_land_scrub_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l2_valid_r |-> busy_r[l2_gidx_r]);

  a_release_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_grp |-> busy_r[release_gidx] && !wr_wait_r[release_gidx]);
`endif

endmodule
