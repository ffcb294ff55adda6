// ============================================================================
// mcc_burst_writer.sv : write groups, read-modify-write and partial merge
// ============================================================================

module mcc_burst_writer
  import mcc_pkg::*;
  import mcc_tp_pkg::first_one;
  import mcc_tp_pkg::FIRST_W;
  import mcc_tp_pkg::FIRST_IDX;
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
  localparam int GROUPS    = TRACKERS + 1;
  localparam int GIDX_W    = $clog2(GROUPS);
  localparam int GRAN_BITS = 64;
  localparam int RB_OWN    = 4;

  localparam logic [GIDX_W-1:0] SCRUB_IDX  = GIDX_W'(TRACKERS);
  localparam logic [SLOT_W-1:0] SLOT_SCRUB = SLOT_W'(TRACKERS + RSV_SCRUB);

  function automatic logic [GRANULES-1:0] gran_range(input logic [2:0] first,
                                                     input logic [GRAN_W-1:0] size);
    for (int g = 0; g < GRANULES; g++) begin
      gran_range[g] = (GRAN_W'(g) >= GRAN_W'(first)) && (GRAN_W'(g) < GRAN_W'(first) + size);
    end
  endfunction

  function automatic logic [DS_DATA_W-1:0] gran_expand(input logic [GRANULES-1:0] mask);
    for (int g = 0; g < GRANULES; g++) begin
      gran_expand[GRAN_BITS*g+:GRAN_BITS] = {GRAN_BITS{mask[g]}};
    end
  endfunction

  // Group index of a downstream tag: the first slot, or the scrub entry
  function automatic logic [GIDX_W-1:0] tag_gidx(input logic [TAG_IDX_W-1:0] index);
    tag_gidx = (SLOT_W'(index) == SLOT_SCRUB) ? SCRUB_IDX : GIDX_W'(index[HSLOT_W-1:0]);
  endfunction

  // One bit of a group vector, read through a power-of-two width
  function automatic logic bit_at(input logic [GROUPS-1:0] vec, input logic [GIDX_W-1:0] idx);
    logic [(1 << GIDX_W)-1:0] wide;
    wide   = (1 << GIDX_W)'(vec);
    bit_at = wide[idx];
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
  // Group state by first slot
  // ==========================================================================

  logic                rs_re;
  logic [GIDX_W-1:0]   rs_raddr;
  bw_rd_t              rs_rdata;
  logic                bs_re;
  logic [GIDX_W-1:0]   bs_raddr;
  bw_bld_t             bs_rdata;
  logic [GRANULES-1:0] bad_rdata;
  logic                ls_re;
  logic [GIDX_W-1:0]   ls_raddr;
  logic [GRANULES-1:0] ls_rdata;
  logic                ms_re;
  logic [GIDX_W-1:0]   ms_raddr;
  bw_mark_t            ms_rdata;
  logic                ds_re;
  logic [GIDX_W-1:0]   ds_raddr;
  bw_done_t            ds_rdata;

  logic                l1_valid_r;
  logic [GIDX_W-1:0]   l1_gidx_r;
  logic [GRANULES-1:0] l1_bad_r;

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_rd_t))
  ) u_rd_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (grp_fire && i_grp.need_read),
    .i_waddr (grp_gidx),
    .i_wdata (grp_rd),
    .i_re    (rs_re),
    .i_raddr (rs_raddr),
    .o_rdata (rs_rdata)
  );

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

  // Mark scope: live granules of lines not yet poisoned
  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    (GRANULES)
  ) u_scope_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (grp_fire),
    .i_waddr (grp_gidx),
    .i_wdata (i_grp.live & ~i_grp.poison),
    .i_re    (ls_re),
    .i_raddr (ls_raddr),
    .o_rdata (ls_rdata)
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

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_mark_t))
  ) u_mark_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (grp_fire),
    .i_waddr (grp_gidx),
    .i_wdata (grp_mark),
    .i_re    (ms_re),
    .i_raddr (ms_raddr),
    .o_rdata (ms_rdata)
  );

  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    ($bits(bw_done_t))
  ) u_done_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (grp_fire),
    .i_waddr (grp_gidx),
    .i_wdata (grp_done),
    .i_re    (ds_re),
    .i_raddr (ds_raddr),
    .o_rdata (ds_rdata)
  );

  // ==========================================================================
  // Read queue and read stage
  // ==========================================================================

  logic              rq_pop;
  logic              rq_any;
  logic [GIDX_W-1:0] rq_gidx;
  logic [GROUPS-1:0] rd_pend_r;
  logic              rs_valid_r;
  logic [GIDX_W-1:0] rs_gidx_r;
  logic              rs_take;
  logic              rs_direct;
  logic              rs_direct_r;
  bw_rd_t            rs_direct_data_r;
  bw_rd_t            rs_data;

  // A read that finds no other waiting and the stage free enters the stage
  // at once, from the group itself, because the state RAM is written in the
  // same cycle
  assign rs_direct = grp_fire && i_grp.need_read && !rq_any && (!rs_valid_r || rs_take);

  // Groups whose read waits for issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= '0;
    end else begin
      if (rq_pop) begin
        rd_pend_r[rq_gidx] <= 1'b0;
      end
      if (grp_fire && i_grp.need_read && !rs_direct) begin
        rd_pend_r[grp_gidx] <= 1'b1;
      end
    end
  end

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_rd_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (rd_pend_r),
    .i_take  (rq_pop),
    .o_valid (rq_any),
    .o_idx   (rq_gidx)
  );

  // The state RAM output holds the request until the stage is taken
  assign rq_pop   = rq_any && (!rs_valid_r || rs_take);
  assign rs_re    = rq_pop;
  assign rs_raddr = rq_gidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs_valid_r  <= 1'b0;
      rs_direct_r <= 1'b0;
    end else if (rq_pop || rs_direct) begin
      rs_valid_r  <= 1'b1;
      rs_direct_r <= rs_direct;
    end else if (rs_take) begin
      rs_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rq_pop) begin
      rs_gidx_r <= rq_gidx;
    end else if (rs_direct) begin
      rs_gidx_r        <= grp_gidx;
      rs_direct_data_r <= grp_rd;
    end
  end

  assign rs_data = rs_direct_r ? rs_direct_data_r : rs_rdata;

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
  assign unused_rsp = ^{i_rsp.burst, i_rsp.corrected, i_rsp.device};

  assign ls_re    = rd_rsp;
  assign ls_raddr = rsp_gidx;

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
  // Build pick, round robin over ready groups
  // ==========================================================================

  logic [GROUPS-1:0] bld_rdy_r;
  logic [GROUPS-1:0] bld_set;
  logic              bld_any;
  logic              bld_pick;
  logic [GIDX_W-1:0] bld_gidx;
  logic              w_free;

  always_comb begin
    bld_set = '0;
    if (grp_fire && !i_grp.need_read) begin
      bld_set[grp_gidx] = 1'b1;
    end
    if (l2_valid_r) begin
      bld_set[l2_gidx_r] = 1'b1;
    end
  end

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_bld_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (bld_rdy_r),
    .i_take  (bld_pick),
    .o_valid (bld_any),
    .o_idx   (bld_gidx)
  );

  assign bld_pick = bld_any && w_free;
  assign bs_re    = bld_pick;
  assign bs_raddr = bld_gidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bld_rdy_r <= '0;
    end else begin
      if (bld_pick) begin
        bld_rdy_r[bld_gidx] <= 1'b0;
      end
      if (grp_fire && !i_grp.need_read) begin
        bld_rdy_r[grp_gidx] <= 1'b1;
      end
      if (l2_valid_r) begin
        bld_rdy_r[l2_gidx_r] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Write build: landed burst and members into the assembly register
  // ==========================================================================

  // The build state RAM output holds the group until the next pick, which
  // comes when the group's write is loaded into the request register.
  logic                 w_valid_r;
  logic [GIDX_W-1:0]    w_gidx_r;
  logic                 w_first_r;
  logic [3:0]           w_issued_r;
  logic [3:0]           w_got_r;
  logic                 w_land_req_r;
  logic                 w_land_have_r;
  logic                 w_complete;
  logic                 w_wr_load;
  logic [DS_DATA_W-1:0] asm_r;

  logic                 mrg_wbuf_re;
  logic [HSLOT_W-1:0]   mrg_wbuf_slot;
  group_member_t        w_member;
  logic                 w_fill;
  logic                 w_rb_grant;
  logic                 w_rb_data;

  logic                 fdata_r;
  logic [2:0]           fdata_gran_r;
  logic [GRAN_W-1:0]    fdata_size_r;
  logic [GRANULES-1:0]  fdata_mask;
  logic [DS_DATA_W-1:0] fdata_shifted;

  assign w_member   = group_member_t'(bs_rdata.member[w_issued_r[2:0]]);
  assign w_fill     = w_valid_r && (w_issued_r != bs_rdata.count) && !mrg_wbuf_re;
  assign w_complete = w_valid_r && !w_first_r && (w_got_r == bs_rdata.count)
                      && (!bs_rdata.need_read || w_land_have_r);
  assign w_free     = !w_valid_r || w_wr_load;

  assign o_wbuf_re   = mrg_wbuf_re || w_fill;
  assign o_wbuf_slot = mrg_wbuf_re ? mrg_wbuf_slot : w_member.slot[HSLOT_W-1:0];

  assign fdata_mask    = gran_range(fdata_gran_r, fdata_size_r);
  assign fdata_shifted = i_wbuf_data << (GRAN_BITS * fdata_gran_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r     <= 1'b0;
      w_first_r     <= 1'b0;
      w_issued_r    <= '0;
      w_got_r       <= '0;
      w_land_req_r  <= 1'b0;
      w_land_have_r <= 1'b0;
      fdata_r       <= 1'b0;
    end else begin
      fdata_r <= w_fill;
      if (bld_pick) begin
        w_valid_r     <= 1'b1;
        w_first_r     <= 1'b1;
        w_issued_r    <= '0;
        w_got_r       <= '0;
        w_land_req_r  <= 1'b0;
        w_land_have_r <= 1'b0;
      end else begin
        if (w_wr_load) begin
          w_valid_r <= 1'b0;
        end
        // First cycle with the group's state: ask for the landed burst
        if (w_first_r) begin
          w_first_r <= 1'b0;
          if (bs_rdata.need_read) begin
            if (w_gidx_r == SCRUB_IDX) begin
              w_land_have_r <= 1'b1;
            end else begin
              w_land_req_r <= 1'b1;
            end
          end
        end
        if (w_rb_grant) begin
          w_land_req_r <= 1'b0;
        end
        if (w_rb_data) begin
          w_land_have_r <= 1'b1;
        end
        if (w_fill) begin
          w_issued_r <= w_issued_r + 4'd1;
        end
        if (fdata_r) begin
          w_got_r <= w_got_r + 4'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bld_pick) begin
      w_gidx_r <= bld_gidx;
    end
    if (w_fill) begin
      fdata_gran_r <= w_member.gran;
      fdata_size_r <= w_member.size;
    end
  end

  // Members and neighbours never share a granule, so their order is free
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GRANULES; g++) begin
      if (fdata_r && fdata_mask[g]) begin
        asm_r[GRAN_BITS*g+:GRAN_BITS] <= fdata_shifted[GRAN_BITS*g+:GRAN_BITS];
      end else if (w_first_r && w_gidx_r == SCRUB_IDX && bs_rdata.nbr[g]) begin
        asm_r[GRAN_BITS*g+:GRAN_BITS] <= scrub_land_r[GRAN_BITS*g+:GRAN_BITS];
      end else if (w_rb_data && bs_rdata.nbr[g]) begin
        asm_r[GRAN_BITS*g+:GRAN_BITS] <= i_rb_data[GRAN_BITS*g+:GRAN_BITS];
      end
    end
  end

  // ==========================================================================
  // Read-side buffer port: merge old lines and landed bursts
  // ==========================================================================

  logic               mrg_rb_valid;
  logic [HSLOT_W-1:0] mrg_rb_slot;
  logic               rb_sel_bld;
  logic               rb_lock_r;
  logic               rb_lock_bld_r;
  logic               rb_turn_r;
  logic               rb_fire;
  logic               own_bld;
  logic               own_empty;
  logic               own_full;
  logic [2:0]         own_count;

  always_comb begin
    if (rb_lock_r) begin
      rb_sel_bld = rb_lock_bld_r;
    end else if (w_land_req_r && mrg_rb_valid) begin
      rb_sel_bld = rb_turn_r;
    end else begin
      rb_sel_bld = w_land_req_r;
    end
  end

  assign o_rb_valid = mrg_rb_valid || w_land_req_r;
  assign o_rb_slot  = rb_sel_bld ? w_gidx_r[HSLOT_W-1:0] : mrg_rb_slot;
  assign rb_fire    = o_rb_valid && i_rb_ready;
  assign w_rb_grant = rb_fire && rb_sel_bld;
  assign w_rb_data  = i_rb_data_valid && own_bld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_lock_r     <= 1'b0;
      rb_lock_bld_r <= 1'b0;
      rb_turn_r     <= 1'b0;
    end else begin
      rb_lock_r     <= o_rb_valid && !i_rb_ready;
      rb_lock_bld_r <= rb_sel_bld;
      if (rb_fire) begin
        rb_turn_r <= !rb_sel_bld;
      end
    end
  end

  // Owner of each read in flight, answered in request order
  mcc_fifo #(
    .WIDTH (1),
    .DEPTH (RB_OWN)
  ) u_rb_owner (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (rb_fire),
    .i_data  (rb_sel_bld),
    .o_full  (own_full),
    .i_pop   (i_rb_data_valid),
    .o_data  (own_bld),
    .o_empty (own_empty),
    .o_count (own_count)
  );

  // ==========================================================================
  // Downstream issue: reads and built writes, alternating
  // ==========================================================================

  logic                ds_valid_r;
  ds_req_t             ds_req_r;
  logic [DS_DATA_W-1:0] ds_wdata_r;
  logic                wr_want;
  logic                ds_turn_r;

  assign wr_want   = w_complete;
  assign ds_load   = (rs_valid_r || wr_want) && (!ds_valid_r || i_ds_ready);
  assign load_rd   = rs_valid_r && (!wr_want || !ds_turn_r);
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
        ds_req_r.tag.index  <= TAG_IDX_W'(gidx_slot(rs_gidx_r));
        ds_req_r.background <= (rs_gidx_r == SCRUB_IDX);
        ds_req_r.age        <= rs_data.age;
        ds_req_r.ignore     <= rs_data.ignore;
        ds_wdata_r          <= '0;
      end else begin
        ds_req_r.write      <= 1'b1;
        ds_req_r.burst      <= bs_rdata.burst;
        ds_req_r.tag.index  <= TAG_IDX_W'(gidx_slot(w_gidx_r));
        ds_req_r.background <= (w_gidx_r == SCRUB_IDX);
        ds_req_r.age        <= bs_rdata.age;
        // Live neighbours that failed the read are written poisoned
        ds_req_r.poison     <= bs_rdata.poison
                               | (bs_rdata.need_read ? (bs_rdata.nbr & bad_rdata) : '0);
        // Granules outside the keep mask are written as zero
        ds_wdata_r          <= asm_r & gran_expand(bs_rdata.keep);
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

  // Lines of live neighbours written poisoned are marked in the descriptor
  // before the burst is released. The mark is requested when the read
  // lands, so it is normally done before the B returns.
  logic [GRANULES-1:0] mark_new;
  logic                mark_push;
  logic                mark_fire;
  logic [GROUPS-1:0]   mk_pend_r;
  logic                mk_any;
  logic                mk_load;
  logic [GIDX_W-1:0]   mk_pick_gidx;
  logic                mk_valid_r;
  logic [GIDX_W-1:0]   mk_gidx_r;
  logic [GRANULES-1:0] mk_gran;
  logic [GIDX_W-1:0]   mdq_gidx;
  logic                mdq_empty;
  logic                mdq_full;
  logic [HSLOT_W:0]    mdq_count;
  logic                mdq_room;
  logic [GROUPS-1:0]   mark_busy_r;

  assign mark_new  = l1_bad_r & ls_rdata;
  assign mark_push = l1_valid_r && (mark_new != '0);

  // Granules to mark, by group
  mcc_bw_state #(
    .TRACKERS (TRACKERS),
    .WIDTH    (GRANULES)
  ) u_mgran_state (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_we    (mark_push),
    .i_waddr (l1_gidx_r),
    .i_wdata (mark_new),
    .i_re    (mk_load),
    .i_raddr (mk_pick_gidx),
    .o_rdata (mk_gran)
  );

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_mark_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (mk_pend_r),
    .i_take  (mk_load),
    .o_valid (mk_any),
    .o_idx   (mk_pick_gidx)
  );

  // A mark is offered only while the done order has room for it
  assign mdq_room  = (mdq_count < (HSLOT_W + 1)'(TRACKERS - 1));
  assign mark_fire = mk_valid_r && i_mark_ready;
  assign mk_load   = mk_any && mdq_room && (!mk_valid_r || mark_fire);
  assign ms_re     = mk_load;
  assign ms_raddr  = mk_pick_gidx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mk_valid_r <= 1'b0;
      mk_pend_r  <= '0;
    end else begin
      if (mk_load) begin
        mk_valid_r <= 1'b1;
      end else if (mark_fire) begin
        mk_valid_r <= 1'b0;
      end
      if (mk_load) begin
        mk_pend_r[mk_pick_gidx] <= 1'b0;
      end
      if (mark_push) begin
        mk_pend_r[l1_gidx_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mk_load) begin
      mk_gidx_r <= mk_pick_gidx;
    end
  end

  assign o_mark_valid  = mk_valid_r;
  assign o_mark_seg    = ms_rdata.seg;
  assign o_mark_sburst = ms_rdata.sburst;
  assign o_mark_gran   = mk_gran;
  assign o_mark_burst  = ms_rdata.burst;

  // Accepted marks in request order, for the done pulses
  mcc_fifo #(
    .WIDTH (GIDX_W),
    .DEPTH (TRACKERS)
  ) u_mark_done_queue (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_push  (mark_fire),
    .i_data  (mk_gidx_r),
    .o_full  (mdq_full),
    .i_pop   (i_mark_done),
    .o_data  (mdq_gidx),
    .o_empty (mdq_empty),
    .o_count (mdq_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_busy_r <= '0;
    end else begin
      if (i_mark_done) begin
        mark_busy_r[mdq_gidx] <= 1'b0;
      end
      if (mark_push) begin
        mark_busy_r[l1_gidx_r] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Completions after the B
  // ==========================================================================

  logic              dq_pop;
  logic              dq_any;
  logic [GIDX_W-1:0] dq_gidx;
  logic [GROUPS-1:0] b_pend_r;
  logic [GROUPS-1:0] b_err_r;
  logic              d_valid_r;
  logic [GIDX_W-1:0] d_gidx_r;
  logic              d_err_r;
  logic [2:0]        d_idx_r;
  logic              done_head;
  logic              done_fire;
  logic              release_grp;
  logic              d_scrub;
  logic [GROUP_MAX-1:0][SLOT_W-1:0] d_slots;

  logic              d_direct;

  // A B that finds no other waiting and the stage free enters the stage at
  // once
  assign d_direct = b_rsp && !dq_any && (!d_valid_r || release_grp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_pend_r <= '0;
    end else begin
      if (dq_pop) begin
        b_pend_r[dq_gidx] <= 1'b0;
      end
      if (b_rsp && !d_direct) begin
        b_pend_r[rsp_gidx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_rsp) begin
      b_err_r[rsp_gidx] <= i_rsp.bus_error;
    end
  end

  mcc_bw_pick #(
    .N (GROUPS)
  ) u_done_pick (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_req   (b_pend_r),
    .i_take  (dq_pop),
    .o_valid (dq_any),
    .o_idx   (dq_gidx)
  );

  assign dq_pop   = dq_any && (!d_valid_r || release_grp);
  assign ds_re    = dq_pop || d_direct;
  assign ds_raddr = dq_pop ? dq_gidx : rsp_gidx;
  assign d_scrub  = (ds_rdata.count == '0);

  // The head waits until the mark of its poisoned neighbours is visible
  assign done_head    = d_valid_r && !bit_at(mark_busy_r, d_gidx_r);
  assign o_done_valid = done_head && !d_scrub;
  assign d_slots      = {ds_rdata.slot, gidx_slot(d_gidx_r)};
  assign o_done_slot  = d_slots[d_idx_r];
  assign o_done_resp  = d_err_r ? RESP_SLVERR : RESP_OKAY;
  assign done_fire    = o_done_valid && i_done_ready;

  assign release_grp  = done_head
                        && (d_scrub || (done_fire && (4'(d_idx_r) + 4'd1 == ds_rdata.count)));

  // The burst is released with the leader's own done, because a write slot
  // can be reallocated as soon as its done has been taken.
  assign o_brel_valid = done_head && (d_scrub || (done_fire && d_idx_r == '0));
  assign o_brel_slot  = gidx_slot(d_gidx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_idx_r   <= '0;
    end else begin
      if (dq_pop || d_direct) begin
        d_valid_r <= 1'b1;
        d_idx_r   <= '0;
      end else if (release_grp) begin
        d_valid_r <= 1'b0;
      end else if (done_fire) begin
        d_idx_r <= d_idx_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dq_pop) begin
      d_gidx_r <= dq_gidx;
      d_err_r  <= bit_at(b_err_r, dq_gidx);
    end else if (d_direct) begin
      d_gidx_r <= rsp_gidx;
      d_err_r  <= i_rsp.bus_error;
    end
  end

  // ==========================================================================
  // Group occupancy
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      if (release_grp) begin
        busy_r[d_gidx_r] <= 1'b0;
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
    .i_rb_ready      (i_rb_ready && !rb_sel_bld),
    .o_rb_slot       (mrg_rb_slot),
    .i_rb_data_valid (i_rb_data_valid && !own_bld),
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
        rd_wait_r[rs_gidx_r] <= 1'b1;
      end
      if (rd_rsp) begin
        rd_wait_r[rsp_gidx] <= 1'b0;
      end
      if (ds_load && !load_rd) begin
        wr_wait_r[w_gidx_r] <= 1'b1;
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

  a_done_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !i_done_ready |=> o_done_valid && $stable(o_done_slot)
                                      && $stable(o_done_resp));

  a_grp_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grp_valid |-> i_grp.count <= 4'(GROUP_MAX));

  a_scrub_reads : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grp_valid && (i_grp.count == '0) |-> i_grp.need_read);

  a_rsp_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_rsp |-> busy_r[rsp_gidx] && rd_wait_r[rsp_gidx]);

  a_read_direct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rs_direct |-> !rq_pop && !rd_pend_r[grp_gidx]);

  a_done_direct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_direct |-> !dq_pop && !b_pend_r[rsp_gidx]);

  a_b_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_rsp |-> busy_r[rsp_gidx] && wr_wait_r[rsp_gidx] && !rd_wait_r[rsp_gidx]);

  a_issue_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ds_load |-> (load_rd ? busy_r[rs_gidx_r] : busy_r[w_gidx_r]));

  a_build_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bld_pick |-> busy_r[bld_gidx] && !rd_wait_r[bld_gidx]);

  a_build_set_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bld_set & bld_rdy_r) == '0);

  // Each group has at most one accepted mark, so the done order never fills
  a_queue_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(mark_fire && mdq_full));

  a_mark_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(mark_busy_r) == $countones(mk_pend_r) + 32'(mdq_count) + 32'(mk_valid_r));

  a_pend_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((rd_pend_r | bld_rdy_r | b_pend_r | mk_pend_r) & ~busy_r) == '0);

  a_rb_owner_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rb_fire && own_full && !i_rb_data_valid) && !(i_rb_data_valid && own_empty)
    && own_count <= 3'(RB_OWN));

  a_land_scrub_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    l2_valid_r |-> busy_r[l2_gidx_r]);

  a_build_quiet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_complete |-> !fdata_r && !w_rb_data && !w_land_req_r);

  a_release_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_grp |-> busy_r[d_gidx_r] && !wr_wait_r[d_gidx_r]);

  a_mark_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(o_mark_seg)
                                      && $stable(o_mark_sburst) && $stable(o_mark_gran)
                                      && $stable(o_mark_burst));

  a_mark_done_owed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mark_done |-> !mdq_empty);

  a_mark_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_push |-> busy_r[l1_gidx_r] && !mark_busy_r[l1_gidx_r]);

  a_mark_gran : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid |-> o_mark_gran != '0);

  a_brel_marked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_brel_valid |-> !mark_busy_r[d_gidx_r]);
`endif

endmodule
