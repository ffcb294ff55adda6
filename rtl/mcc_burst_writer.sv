// ============================================================================
// mcc_burst_writer.sv : write groups, read-modify-write and partial merge
// ============================================================================

module mcc_burst_writer
  import mcc_pkg::*;
#(
  parameter int TRACKERS = 128,
  parameter int CONTEXTS = 8,
  localparam int HSLOT_W = $clog2(TRACKERS)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Sealed groups and scrub rewrites
  input  logic                    i_grp_valid,
  output logic                    o_grp_ready,
  input  group_t                  i_grp,

  // Write line buffer, data one cycle after o_wbuf_re
  output logic                    o_wbuf_re,
  output logic [HSLOT_W-1:0]      o_wbuf_slot,
  input  logic [HOST_DATA_W-1:0]  i_wbuf_data,
  input  logic [HOST_STRB_W-1:0]  i_wbuf_strb,

  // Downstream reads and writes (TAG_RMW)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  output logic [DS_DATA_W-1:0]    o_ds_wdata,
  input  logic                    i_rsp_valid,
  input  ds_rsp_t                 i_rsp,
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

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
  output logic                    o_rb_valid,
  input  logic                    i_rb_ready,
  output logic [HSLOT_W-1:0]      o_rb_slot,
  input  logic                    i_rb_data_valid,
  input  logic [HOST_DATA_W-1:0]  i_rb_data,
  output logic                    o_mrg_valid,
  input  logic                    i_mrg_ready,
  output logic [HSLOT_W-1:0]      o_mrg_slot,
  output logic [HOST_DATA_W-1:0]  o_mrg_data
);

  localparam int CTX_W    = $clog2(CONTEXTS);
  localparam int CCNT_W   = $clog2(CONTEXTS + 1);
  localparam int GRAN_BITS = 64;

  // Scrub rewrites come only from the reserved scrub slot
  localparam logic [SLOT_W-1:0] SLOT_SCRUB = SLOT_W'(TRACKERS + RSV_SCRUB);

  // ==========================================================================
  // Context state
  // ==========================================================================

  logic [CONTEXTS-1:0]     busy_r;
  logic [CONTEXTS-1:0]     fill_done_r;
  logic [CONTEXTS-1:0]     rd_pend_r;
  logic [CONTEXTS-1:0]     rd_wait_r;
  logic [CONTEXTS-1:0]     wr_sent_r;
  logic [CONTEXTS-1:0]     b_err_r;
  logic [CONTEXTS-1:0]     mark_busy_r;

  logic [BURST_ADDR_W-1:0] burst_r       [CONTEXTS];
  logic [3:0]              count_r       [CONTEXTS];
  group_member_t           member_r      [CONTEXTS][GROUP_MAX];
  logic [GRANULES-1:0]     member_mask_r [CONTEXTS];
  logic [GRANULES-1:0]     keep_r        [CONTEXTS];
  logic [GRANULES-1:0]     grp_poison_r  [CONTEXTS];
  logic [GRANULES-1:0]     wr_poison_r   [CONTEXTS];
  logic [AGE_W-1:0]        age_r         [CONTEXTS];
  logic [SEG_W-1:0]        seg_r         [CONTEXTS];
  logic [SBURST_W-1:0]     sburst_r      [CONTEXTS];
  logic [GRANULES-1:0]     mark_scope_r  [CONTEXTS];
  logic [GRANULES-1:0]     mark_gran_r   [CONTEXTS];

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

  // ==========================================================================
  // Group acceptance
  // ==========================================================================

  logic                grp_fire;
  logic [CTX_W-1:0]    free_ctx;
  logic                free_any;
  group_member_t       grp_member [GROUP_MAX];
  logic [GRANULES-1:0] grp_member_mask;
  logic [GRANULES-1:0] grp_keep;

  always_comb begin
    free_any = 1'b0;
    free_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (!busy_r[c]) begin
        free_any = 1'b1;
        free_ctx = CTX_W'(c);
      end
    end
  end

  assign o_grp_ready = free_any;
  assign grp_fire    = i_grp_valid && free_any;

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
  assign grp_keep = (i_grp.count == '0) ? '1 : (grp_member_mask | i_grp.live);

  // ==========================================================================
  // Read responses
  // ==========================================================================

  logic                 rsp_rmw;
  logic                 rd_rsp;
  logic                 b_rsp;
  logic [CTX_W-1:0]     rsp_ctx;

  logic                 rd_land_r;
  logic [CTX_W-1:0]     rd_land_ctx_r;
  logic [DS_DATA_W-1:0] rd_land_data_r;
  logic [GRANULES-1:0]  rd_land_bad_r;

  assign rsp_rmw = i_rsp_valid && (i_rsp.tag.kind == TAG_RMW);
  assign rd_rsp  = rsp_rmw && !i_rsp.write;
  assign b_rsp   = rsp_rmw && i_rsp.write;
  assign rsp_ctx = i_rsp.tag.index[CTX_W-1:0];

  // Burst number and correction report are not needed here
  logic unused_rsp;
  assign unused_rsp = ^{i_rsp.burst, i_rsp.corrected, i_rsp.device,
                        i_rsp.tag.index[TAG_IDX_W-1:CTX_W]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_land_r <= 1'b0;
    end else begin
      rd_land_r <= rd_rsp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_rsp) begin
      rd_land_ctx_r  <= rsp_ctx;
      rd_land_data_r <= i_rsp_data;
      rd_land_bad_r  <= i_rsp.bus_error ? '1 : (i_rsp.uncorr | i_rsp.poisoned);
    end
  end

  // ==========================================================================
  // Write buffer port: merge first, member fill otherwise
  // ==========================================================================

  logic               mrg_wbuf_re;
  logic [HSLOT_W-1:0] mrg_wbuf_slot;

  logic [CTX_W-1:0]   fill_q_r [CONTEXTS];
  logic [CTX_W-1:0]   fill_head_r;
  logic [CTX_W-1:0]   fill_tail_r;
  logic [CCNT_W-1:0]  fill_used_r;
  logic [2:0]         fill_idx_r;
  logic [CTX_W-1:0]   fill_ctx;
  group_member_t      fill_member;
  logic               fill_last;
  logic               fill_fire;
  logic               fill_push;

  // Member data lands in the context RAM the cycle after the read, the same
  // cycle a read response lands, so a fill read waits out a response cycle.
  assign fill_ctx    = fill_q_r[fill_head_r];
  assign fill_member = member_r[fill_ctx][fill_idx_r];
  assign fill_last   = (4'(fill_idx_r) + 4'd1 == count_r[fill_ctx]);
  assign fill_fire   = (fill_used_r != '0) && !mrg_wbuf_re && !rd_rsp;
  assign fill_push   = grp_fire && (i_grp.count != '0);

  assign o_wbuf_re   = mrg_wbuf_re || fill_fire;
  assign o_wbuf_slot = mrg_wbuf_re ? mrg_wbuf_slot : fill_member.slot[HSLOT_W-1:0];

  logic               fdata_r;
  logic               fdata_last_r;
  logic [CTX_W-1:0]   fdata_ctx_r;
  logic [2:0]         fdata_gran_r;
  logic [GRAN_W-1:0]  fdata_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_head_r  <= '0;
      fill_tail_r  <= '0;
      fill_used_r  <= '0;
      fill_idx_r   <= '0;
      fdata_r      <= 1'b0;
      fdata_last_r <= 1'b0;
    end else begin
      if (fill_push) begin
        fill_tail_r <= fill_tail_r + 1'b1;
      end
      if (fill_fire) begin
        if (fill_last) begin
          fill_head_r <= fill_head_r + 1'b1;
          fill_idx_r  <= '0;
        end else begin
          fill_idx_r <= fill_idx_r + 1'b1;
        end
      end
      fill_used_r  <= fill_used_r + CCNT_W'(fill_push) - CCNT_W'(fill_fire && fill_last);
      fdata_r      <= fill_fire;
      fdata_last_r <= fill_fire && fill_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_push) begin
      fill_q_r[fill_tail_r] <= free_ctx;
    end
    if (fill_fire) begin
      fdata_ctx_r  <= fill_ctx;
      fdata_gran_r <= fill_member.gran;
      fdata_size_r <= fill_member.size;
    end
  end

  // ==========================================================================
  // Context burst RAM, one bank per granule
  // ==========================================================================

  logic [GRANULES-1:0]               bank_we;
  logic [GRANULES-1:0][CTX_W-1:0]    bank_waddr;
  logic [GRANULES-1:0][GRAN_BITS-1:0] bank_wdata;
  logic                              bank_re;
  logic [CTX_W-1:0]                  bank_raddr;
  logic [DS_DATA_W-1:0]              bank_rdata;
  logic [GRANULES-1:0]               fdata_mask;
  logic [DS_DATA_W-1:0]              fdata_shifted;

  assign fdata_mask    = gran_range(fdata_gran_r, fdata_size_r);
  assign fdata_shifted = i_wbuf_data << (GRAN_BITS * fdata_gran_r);

  always_comb begin
    for (int g = 0; g < GRANULES; g++) begin
      if (fdata_r && fdata_mask[g]) begin
        bank_we[g]    = 1'b1;
        bank_waddr[g] = fdata_ctx_r;
        bank_wdata[g] = fdata_shifted[GRAN_BITS*g+:GRAN_BITS];
      end else begin
        bank_we[g]    = rd_land_r && !member_mask_r[rd_land_ctx_r][g];
        bank_waddr[g] = rd_land_ctx_r;
        bank_wdata[g] = rd_land_data_r[GRAN_BITS*g+:GRAN_BITS];
      end
    end
  end

  for (genvar g = 0; g < GRANULES; g++) begin : g_bank
    mcc_ram_1r1w #(
      .DEPTH (CONTEXTS),
      .WIDTH (GRAN_BITS)
    ) u_bank (
      .i_clk   (i_clk),
      .i_we    (bank_we[g]),
      .i_waddr (bank_waddr[g]),
      .i_wdata (bank_wdata[g]),
      .i_re    (bank_re),
      .i_raddr (bank_raddr),
      .o_rdata (bank_rdata[GRAN_BITS*g+:GRAN_BITS])
    );
  end

  // ==========================================================================
  // Downstream issue, round robin over contexts
  // ==========================================================================

  logic [CONTEXTS-1:0] rd_want;
  logic [CONTEXTS-1:0] wr_want;
  logic [CTX_W-1:0]    rr_ptr_r;
  logic                pick_valid;
  logic [CTX_W-1:0]    pick;
  logic                ds_load;
  logic                ds_fire;
  logic                issue_rd;
  logic                issue_wr;

  logic                ds_valid_r;
  ds_req_t             ds_req_r;
  logic [GRANULES-1:0] wmask_r;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      rd_want[c] = busy_r[c] && rd_pend_r[c];
      wr_want[c] = busy_r[c] && fill_done_r[c] && !rd_pend_r[c] && !rd_wait_r[c]
                   && !wr_sent_r[c];
    end
  end

  always_comb begin
    logic [CTX_W-1:0] idx;
    pick_valid = 1'b0;
    pick       = '0;
    for (int k = 0; k < CONTEXTS; k++) begin
      idx = rr_ptr_r + CTX_W'(k);
      if (!pick_valid && (rd_want[idx] || wr_want[idx])) begin
        pick_valid = 1'b1;
        pick       = idx;
      end
    end
  end

  assign ds_fire  = ds_valid_r && i_ds_ready;
  assign ds_load  = pick_valid && (!ds_valid_r || i_ds_ready);
  assign issue_rd = ds_load && rd_want[pick];
  assign issue_wr = ds_load && !rd_want[pick];

  // The RAM read happens only when a write is loaded, so its output holds
  // the burst steady while the request waits for ready.
  assign bank_re    = issue_wr;
  assign bank_raddr = pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_valid_r <= 1'b0;
      rr_ptr_r   <= '0;
    end else begin
      if (ds_load) begin
        ds_valid_r <= 1'b1;
        rr_ptr_r   <= pick + 1'b1;
      end else if (ds_fire) begin
        ds_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r            <= '0;
      ds_req_r.write      <= issue_wr;
      ds_req_r.burst      <= burst_r[pick];
      ds_req_r.tag.kind   <= TAG_RMW;
      ds_req_r.tag.index  <= TAG_IDX_W'(pick);
      ds_req_r.background <= (count_r[pick] == '0);
      ds_req_r.age        <= age_r[pick];
      ds_req_r.ignore     <= issue_wr ? '0 : (grp_poison_r[pick] | ~keep_r[pick]
                                              | member_mask_r[pick]);
      ds_req_r.poison     <= issue_wr ? wr_poison_r[pick] : '0;
      wmask_r             <= keep_r[pick];
    end
  end

  assign o_ds_valid = ds_valid_r;
  assign o_ds_req   = ds_req_r;
  assign o_ds_wdata = bank_rdata & gran_expand(wmask_r);

  // ==========================================================================
  // Poison marks
  // ==========================================================================

  // Lines of live neighbours written poisoned are marked in the descriptor
  // before the burst is released. The mark is requested when the read
  // lands, so it is normally done before the B returns.
  logic [CTX_W-1:0]    mark_q_r [CONTEXTS];
  logic [CTX_W-1:0]    mark_tail_r;
  logic [CTX_W-1:0]    mark_req_r;
  logic [CTX_W-1:0]    mark_head_r;
  logic [CCNT_W-1:0]   mark_wait_r;
  logic [GRANULES-1:0] mark_new;
  logic                mark_push;
  logic                mark_fire;
  logic [CTX_W-1:0]    mark_ctx;
  logic [CTX_W-1:0]    mark_done_ctx;

  assign mark_new  = rd_land_bad_r & mark_scope_r[rd_land_ctx_r];
  assign mark_push = rd_land_r && (mark_new != '0);

  assign mark_ctx      = mark_q_r[mark_req_r];
  assign mark_done_ctx = mark_q_r[mark_head_r];
  assign o_mark_valid  = (mark_wait_r != '0);
  assign o_mark_seg    = seg_r[mark_ctx];
  assign o_mark_sburst = sburst_r[mark_ctx];
  assign o_mark_gran   = mark_gran_r[mark_ctx];
  assign o_mark_burst  = burst_r[mark_ctx];
  assign mark_fire     = o_mark_valid && i_mark_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_tail_r <= '0;
      mark_req_r  <= '0;
      mark_head_r <= '0;
      mark_wait_r <= '0;
    end else begin
      if (mark_push) begin
        mark_tail_r <= mark_tail_r + 1'b1;
      end
      if (mark_fire) begin
        mark_req_r <= mark_req_r + 1'b1;
      end
      if (i_mark_done) begin
        mark_head_r <= mark_head_r + 1'b1;
      end
      mark_wait_r <= mark_wait_r + CCNT_W'(mark_push) - CCNT_W'(mark_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_push) begin
      mark_q_r[mark_tail_r]      <= rd_land_ctx_r;
      mark_gran_r[rd_land_ctx_r] <= mark_new;
    end
  end

  // ==========================================================================
  // Completions in order of B arrival
  // ==========================================================================

  logic [CTX_W-1:0]  done_q_r [CONTEXTS];
  logic [CTX_W-1:0]  done_head_r;
  logic [CTX_W-1:0]  done_tail_r;
  logic [CCNT_W-1:0] done_used_r;
  logic [2:0]        done_idx_r;
  logic [CTX_W-1:0]  done_ctx;
  logic              done_fire;
  logic              release_ctx;

  logic              done_head;

  // The head waits until the mark of its poisoned neighbours is visible
  assign done_ctx     = done_q_r[done_head_r];
  assign done_head    = (done_used_r != '0) && !mark_busy_r[done_ctx];
  assign o_done_valid = done_head && (count_r[done_ctx] != '0);
  assign o_done_slot  = member_r[done_ctx][done_idx_r].slot;
  assign o_done_resp  = b_err_r[done_ctx] ? RESP_SLVERR : RESP_OKAY;
  assign done_fire    = o_done_valid && i_done_ready;

  assign release_ctx  = done_head
                        && ((count_r[done_ctx] == '0)
                            || (done_fire && (4'(done_idx_r) + 4'd1 == count_r[done_ctx])));

  // The burst is released with the leader's own done, because a write slot
  // can be reallocated as soon as its done has been taken.
  assign o_brel_valid = done_head
                        && ((count_r[done_ctx] == '0) || (done_fire && done_idx_r == '0));
  assign o_brel_slot  = (count_r[done_ctx] == '0) ? SLOT_SCRUB : member_r[done_ctx][0].slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_head_r <= '0;
      done_tail_r <= '0;
      done_used_r <= '0;
      done_idx_r  <= '0;
    end else begin
      if (b_rsp) begin
        done_tail_r <= done_tail_r + 1'b1;
      end
      if (release_ctx) begin
        done_head_r <= done_head_r + 1'b1;
        done_idx_r  <= '0;
      end else if (done_fire) begin
        done_idx_r <= done_idx_r + 1'b1;
      end
      done_used_r <= done_used_r + CCNT_W'(b_rsp) - CCNT_W'(release_ctx);
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_rsp) begin
      done_q_r[done_tail_r] <= rsp_ctx;
    end
  end

  // ==========================================================================
  // Context control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      fill_done_r <= '0;
      rd_pend_r   <= '0;
      rd_wait_r   <= '0;
      wr_sent_r   <= '0;
      b_err_r     <= '0;
      mark_busy_r <= '0;
    end else begin
      if (grp_fire) begin
        busy_r[free_ctx]      <= 1'b1;
        fill_done_r[free_ctx] <= (i_grp.count == '0);
        rd_pend_r[free_ctx]   <= i_grp.need_read;
        rd_wait_r[free_ctx]   <= 1'b0;
        wr_sent_r[free_ctx]   <= 1'b0;
        b_err_r[free_ctx]     <= 1'b0;
        mark_busy_r[free_ctx] <= 1'b0;
      end

      if (fdata_r && fdata_last_r) begin
        fill_done_r[fdata_ctx_r] <= 1'b1;
      end

      if (issue_rd) begin
        rd_pend_r[pick] <= 1'b0;
        rd_wait_r[pick] <= 1'b1;
      end

      if (rd_land_r) begin
        rd_wait_r[rd_land_ctx_r] <= 1'b0;
      end

      if (mark_push) begin
        mark_busy_r[rd_land_ctx_r] <= 1'b1;
      end
      if (i_mark_done) begin
        mark_busy_r[mark_done_ctx] <= 1'b0;
      end

      if (issue_wr) begin
        wr_sent_r[pick] <= 1'b1;
      end

      if (b_rsp) begin
        b_err_r[rsp_ctx] <= i_rsp.bus_error;
      end

      if (release_ctx) begin
        busy_r[done_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grp_fire) begin
      burst_r[free_ctx]       <= i_grp.burst;
      count_r[free_ctx]       <= i_grp.count;
      member_mask_r[free_ctx] <= grp_member_mask;
      keep_r[free_ctx]        <= grp_keep;
      grp_poison_r[free_ctx]  <= i_grp.poison;
      wr_poison_r[free_ctx]   <= i_grp.poison;
      age_r[free_ctx]         <= i_grp.age;
      seg_r[free_ctx]         <= i_grp.seg;
      sburst_r[free_ctx]      <= i_grp.sburst;
      mark_scope_r[free_ctx]  <= i_grp.live & ~i_grp.poison;
      for (int m = 0; m < GROUP_MAX; m++) begin
        member_r[free_ctx][m] <= grp_member[m];
      end
    end

    // Live neighbours that failed the read are written poisoned
    if (rd_land_r) begin
      wr_poison_r[rd_land_ctx_r] <= grp_poison_r[rd_land_ctx_r]
                                    | (keep_r[rd_land_ctx_r] & ~member_mask_r[rd_land_ctx_r]
                                       & rd_land_bad_r);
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
    .o_rb_valid      (o_rb_valid),
    .i_rb_ready      (i_rb_ready),
    .o_rb_slot       (o_rb_slot),
    .i_rb_data_valid (i_rb_data_valid),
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
    assert ((CONTEXTS & (CONTEXTS - 1)) == 0 && CONTEXTS >= 2)
    else $error("mcc_burst_writer: CONTEXTS must be a power of two");
  end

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
    rd_rsp |-> busy_r[rsp_ctx] && rd_wait_r[rsp_ctx]);

  a_b_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_rsp |-> busy_r[rsp_ctx] && wr_sent_r[rsp_ctx]);

  a_issue_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ds_load |-> busy_r[pick]);

  a_fill_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_fire |-> busy_r[fill_ctx] && !fill_done_r[fill_ctx]);

  a_bank_collision : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fdata_r && rd_land_r));

  a_fill_queue_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_used_r <= CCNT_W'(CONTEXTS) && done_used_r <= CCNT_W'(CONTEXTS));

  a_release_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_ctx |-> busy_r[done_ctx]);

  // Marks accepted or waiting, to check the done pulses
  logic [CCNT_W-1:0] mark_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_used_r <= '0;
    end else begin
      mark_used_r <= mark_used_r + CCNT_W'(mark_push) - CCNT_W'(i_mark_done);
    end
  end

  a_mark_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(o_mark_seg)
                                      && $stable(o_mark_sburst) && $stable(o_mark_gran)
                                      && $stable(o_mark_burst));

  a_mark_done_owed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mark_done |-> mark_used_r != mark_wait_r);

  a_mark_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_push |-> busy_r[rd_land_ctx_r] && !mark_busy_r[rd_land_ctx_r]);

  a_mark_gran : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_valid |-> o_mark_gran != '0);

  a_brel_marked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_brel_valid |-> !mark_busy_r[done_ctx]);
`endif

endmodule
