// ============================================================================
// mcc_mem_arbiter.sv : downstream AXI4 master, arbitration and ECC
// ============================================================================

module mcc_mem_arbiter
  import mcc_pkg::*;
#(
  parameter bit  ROWHAMMER_EN = 1'b1,
  parameter int  REQUESTERS   = 5
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic [AGE_W-1:0]                   i_now,
  input  cfg_t                               i_cfg,

  // Requesters: 0 line reads, 1 burst writer, 2 descriptor cache,
  // 3 space manager, 4 scrubber
  input  logic [REQUESTERS-1:0]              i_req_valid,
  output logic [REQUESTERS-1:0]              o_req_ready,
  // The masks of i_req are not read: they come on i_req_mask, which the
  // line-read requester forms after its request register
  /* verilator lint_off UNUSEDSIGNAL */
  input  ds_req_t [REQUESTERS-1:0]           i_req,
  /* verilator lint_on UNUSEDSIGNAL */
  input  ds_mask_t [REQUESTERS-1:0]          i_req_mask,
  input  logic [REQUESTERS-1:0][DS_DATA_W-1:0] i_req_wdata,

  // Background work that a demand slot waits on, at that slot's age
  input  logic                               i_promote_recomp,
  input  logic [AGE_W-1:0]                   i_promote_recomp_age,
  input  logic                               i_promote_scrub,
  input  logic [AGE_W-1:0]                   i_promote_scrub_age,

  // Decoded responses, broadcast, never back-pressured. A held line of the
  // tracker pool pauses the read data instead.
  input  logic                               i_rsp_hold,
  output logic                               o_rsp_valid,
  output ds_rsp_t                            o_rsp,
  output logic [DS_DATA_W-1:0]               o_rsp_data,

  // Downstream AXI4 master
  output logic                               o_awvalid,
  input  logic                               i_awready,
  output logic [DS_ID_W-1:0]                 o_awid,
  output logic [DRAM_ADDR_W-1:0]             o_awaddr,
  output logic [7:0]                         o_awlen,
  output logic [2:0]                         o_awsize,
  output logic [1:0]                         o_awburst,
  output logic                               o_wvalid,
  input  logic                               i_wready,
  output logic [DS_DATA_W-1:0]               o_wdata,
  output logic [DS_DATA_W/8-1:0]             o_wstrb,
  output logic [DS_USER_W-1:0]               o_wuser,
  output logic                               o_wlast,
  input  logic                               i_bvalid,
  output logic                               o_bready,
  input  logic [DS_ID_W-1:0]                 i_bid,
  input  logic [1:0]                         i_bresp,
  output logic                               o_arvalid,
  input  logic                               i_arready,
  output logic [DS_ID_W-1:0]                 o_arid,
  output logic [DRAM_ADDR_W-1:0]             o_araddr,
  output logic [7:0]                         o_arlen,
  output logic [2:0]                         o_arsize,
  output logic [1:0]                         o_arburst,
  input  logic                               i_rvalid,
  output logic                               o_rready,
  input  logic [DS_ID_W-1:0]                 i_rid,
  input  logic [DS_DATA_W-1:0]               i_rdata,
  input  logic [DS_USER_W-1:0]               i_ruser,
  input  logic [1:0]                         i_rresp,
  input  logic                               i_rlast,

  // Neighbour-refresh requests
  output logic                               o_nrr_valid,
  input  logic                               i_nrr_ready,
  output logic                               o_nrr_subch,
  output logic                               o_nrr_rank,
  output logic [MAP_BANK_W-1:0]              o_nrr_bank,
  output logic [MAP_ROW_W-1:0]               o_nrr_row,

  // Codec state for the registers
  output logic [ALL_DEVICES-1:0][15:0]       o_dev_count,
  output logic [ALL_DEVICES-1:0]             o_failed,
  output logic                               o_ev_dev_failed,
  output logic                               o_ev_corrected,
  output logic                               o_ev_uncorr,

  output logic                               o_err_valid,
  output err_rec_t                           o_err_rec,
  output logic                               o_fail_valid,
  output err_rec_t                           o_fail_rec,
  output logic                               o_stat_bg_slot,
  output logic                               o_stat_rh_request
);

  localparam int HOLD       = 4;
  localparam int CANDIDATES = REQUESTERS + HOLD;
  localparam int IDS        = 1 << DS_ID_W;
  localparam int CMD_W      = DS_ID_W + DRAM_ADDR_W;
  localparam int WBEAT_W    = DS_USER_W + DS_DATA_W;

  // ==========================================================================
  // Requester entries
  // ==========================================================================

  // Each requester has one entry register, and its ready is a flop that
  // says the entry is free, so no path runs from a request to its ready.
  // A request taken while the entry is free is a candidate in the same
  // cycle, and it waits in the entry only when it is not granted.
  logic [REQUESTERS-1:0]                         ready_r;
  logic [REQUESTERS-1:0]                         entry_valid_r;
  logic [REQUESTERS-1:0]                         entry_valid_nxt;
  ds_req_t [REQUESTERS-1:0]                      entry_req_r;
  ds_class_t [REQUESTERS-1:0]                    entry_cls_r;
  logic [REQUESTERS-1:0][DS_DATA_W-1:0]          entry_wdata_r;
  logic [REQUESTERS-1:0]                         head_valid;
  ds_req_t [REQUESTERS-1:0]                      head_req;
  ds_class_t [REQUESTERS-1:0]                    head_cls;
  logic [REQUESTERS-1:0][DS_DATA_W-1:0]          head_wdata;
  logic [REQUESTERS-1:0]                         head_take;
  ds_req_t [REQUESTERS-1:0]                      port_req;

  // Offered request with its masks
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      port_req[r]        = i_req[r];
      port_req[r].ignore = i_req_mask[r].ignore;
      port_req[r].hole   = i_req_mask[r].hole;
      port_req[r].poison = i_req_mask[r].poison;
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      head_valid[r] = entry_valid_r[r] || (ready_r[r] && i_req_valid[r]);
      head_req[r]   = entry_valid_r[r] ? entry_req_r[r] : port_req[r];
      head_cls[r]   = entry_valid_r[r] ? entry_cls_r[r]
                    : ds_class(i_req[r].tag.kind, i_req[r].background);
      head_wdata[r] = entry_valid_r[r] ? entry_wdata_r[r] : i_req_wdata[r];
    end
  end

  assign entry_valid_nxt = head_valid & ~head_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
      ready_r       <= '0;
    end else begin
      entry_valid_r <= entry_valid_nxt;
      ready_r       <= ~entry_valid_nxt;
    end
  end

  // A free entry loads the port every cycle, and keeps it when it fills. The
  // class of the request is decoded as it is loaded.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REQUESTERS; r++) begin
      if (!entry_valid_r[r]) begin
        entry_req_r[r]   <= port_req[r];
        entry_cls_r[r]   <= ds_class(i_req[r].tag.kind, i_req[r].background);
        entry_wdata_r[r] <= i_req_wdata[r];
      end
    end
  end

  // The ready is the flop alone, and every candidate comes from flops that
  // reset clears, so no path runs from i_rst_n to the ready or the choice
  assign o_req_ready = ready_r;

  // ==========================================================================
  // Candidates: requester heads, then rows held aside
  // ==========================================================================

  logic [HOLD-1:0]                               hold_valid_r;
  ds_req_t [HOLD-1:0]                            hold_req_r;
  ds_class_t [HOLD-1:0]                          hold_cls_r;
  logic [HOLD-1:0][DS_DATA_W-1:0]                hold_wdata_r;

  logic [CANDIDATES-1:0]                         cand_valid;
  ds_req_t [CANDIDATES-1:0]                      cand_req;
  ds_class_t [CANDIDATES-1:0]                    cand_cls;
  logic [CANDIDATES-1:0][BURST_ADDR_W-1:0]       cand_burst;
  logic [CANDIDATES-1:0][AGE_W-1:0]              cand_wait;
  logic [CANDIDATES-1:0]                         cand_background;
  logic [CANDIDATES-1:0]                         cand_prefetch;
  logic [CANDIDATES-1:0]                         cand_scrub;
  logic [CANDIDATES-1:0]                         cand_write_path;

  // Promotion registered, so that only a flop selects the class and wait.
  // The waits and their order are kept in mcc_ma_age.
  logic                                          promote_recomp_r;
  logic                                          promote_scrub_r;
  logic [CANDIDATES-1:0][CANDIDATES-1:0]         cand_older;
  logic [REQUESTERS-1:0][AGE_W-1:0]              req_stamp;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      req_stamp[r] = i_req[r].age;
    end
  end

  // Recompaction commands, and scrub rewrites (the burst writer's background
  // commands), go in the demand class at the waiting slot's age while one
  // waits, whether at a requester head or held aside
  logic [CANDIDATES-1:0] cand_promote_recomp;
  logic [CANDIDATES-1:0] cand_promote_scrub;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      if (c < REQUESTERS) begin
        cand_valid[c] = head_valid[c];
        cand_req[c]   = head_req[c];
        cand_cls[c]   = head_cls[c];
      end else begin
        cand_valid[c] = hold_valid_r[c-REQUESTERS];
        cand_req[c]   = hold_req_r[c-REQUESTERS];
        cand_cls[c]   = hold_cls_r[c-REQUESTERS];
      end
      cand_promote_recomp[c] = promote_recomp_r && cand_cls[c].recomp;
      cand_promote_scrub[c]  = promote_scrub_r && cand_cls[c].rmw && cand_cls[c].background;
      cand_burst[c]      = cand_req[c].burst;
      cand_background[c] = cand_cls[c].background
                           && !cand_promote_recomp[c] && !cand_promote_scrub[c];
      cand_prefetch[c]   = cand_cls[c].prefetch;
      cand_scrub[c]      = cand_cls[c].scrub;
      cand_write_path[c] = cand_cls[c].rmw && !cand_background[c] && !cand_promote_scrub[c];
    end
  end

  // ==========================================================================
  // Address map and row-hammer checks
  // ==========================================================================

  logic [CANDIDATES-1:0]    held;
  logic [CANDIDATES-1:0]    bank_wait;
  logic                     issue_ok;
  logic                     issue;
  ds_req_t                  issue_req;
  logic [DRAM_ADDR_W-1:0]   issue_addr;

  mcc_addr_map #(
    .ROWHAMMER_EN (ROWHAMMER_EN),
    .CHECKS       (CANDIDATES)
  ) u_addr_map (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (i_cfg),
    .i_chk_burst       (cand_burst),
    .o_chk_held        (held),
    .o_chk_wait        (bank_wait),
    .o_issue_ok        (issue_ok),
    .i_issue_valid     (issue),
    .i_issue_burst     (issue_req.burst),
    .o_issue_addr      (issue_addr),
    .o_nrr_valid       (o_nrr_valid),
    .i_nrr_ready       (i_nrr_ready),
    .o_nrr_subch       (o_nrr_subch),
    .o_nrr_rank        (o_nrr_rank),
    .o_nrr_bank        (o_nrr_bank),
    .o_nrr_row         (o_nrr_row),
    .o_stat_rh_request (o_stat_rh_request)
  );

  // ==========================================================================
  // Choice
  // ==========================================================================

  logic                     ar_space;
  logic                     aw_space;
  logic                     w_space;
  logic                     id_avail;
  logic [DS_ID_W-1:0]       id_next;
  logic [CANDIDATES-1:0]    eligible;
  logic [CANDIDATES-1:0]    grant;
  logic                     grant_valid;
  logic                     bg_slot;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      eligible[c] = cand_valid[c] && !held[c] && !bank_wait[c] && id_avail && issue_ok
                 && (cand_req[c].write ? (aw_space && w_space) : ar_space);
    end
  end

  mcc_ma_select #(
    .CANDIDATES (CANDIDATES),
    .SHARE      (8),
    .WP_BOUND   (16)
  ) u_select (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_valid            (cand_valid),
    .i_eligible         (eligible),
    .i_background       (cand_background),
    .i_write_path       (cand_write_path),
    .i_bg_first         (cand_prefetch),
    .i_bg_last          (cand_scrub),
    .i_wait             (cand_wait),
    .i_older            (cand_older),
    .o_valid            (grant_valid),
    .o_grant            (grant),
    .o_bg_slot          (bg_slot)
  );

  // The statistics pulse is registered, a cycle after its grant
  logic bg_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bg_slot_r <= 1'b0;
    end else begin
      bg_slot_r <= bg_slot;
    end
  end

  assign o_stat_bg_slot = bg_slot_r;

  assign issue = grant_valid;

  // Only the burst address and the direction are taken from the choice in
  // its cycle; the rest of the command follows a cycle later (below)
  always_comb begin
    issue_req = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (grant[c]) begin
        issue_req |= cand_req[c];
      end
    end
  end

  // ==========================================================================
  // Hold-aside buffer
  // ==========================================================================

  // A head whose row waits for its refresh moves aside so that the
  // requester's later requests to other rows can pass
  logic [REQUESTERS-1:0]    park_want;
  logic [REQUESTERS-1:0]    park;
  logic [HOLD-1:0]          park_slot;
  logic                     park_any;

  always_comb begin
    logic found;
    park_want = head_valid & held[REQUESTERS-1:0];
    park      = '0;
    park_slot = '0;
    found     = 1'b0;
    for (int h = 0; h < HOLD; h++) begin
      if (!hold_valid_r[h] && !found) begin
        park_slot[h] = 1'b1;
        found        = 1'b1;
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (park_want[r] && found) begin
        park[r] = 1'b1;
        found   = 1'b0;
      end
    end
  end

  assign park_any = (park != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      for (int h = 0; h < HOLD; h++) begin
        if (park_any && park_slot[h]) begin
          hold_valid_r[h] <= 1'b1;
        end else if (grant[REQUESTERS+h]) begin
          hold_valid_r[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HOLD; h++) begin
      if (park_any && park_slot[h]) begin
        for (int r = 0; r < REQUESTERS; r++) begin
          if (park[r]) begin
            hold_req_r[h] <= head_req[r];
            hold_cls_r[h] <= head_cls[r];
          end
        end
      end
    end
  end

  // The write data of a parked request follows a cycle later, from its
  // entry, which holds it in that cycle whether the request came from the
  // entry or straight from the port. The wide data thus never waits on the
  // entry's select, and the row's data is read only in the cycle after its
  // grant, when it is in place.
  logic                  park_copy_r;
  logic [REQUESTERS-1:0] park_from_r;
  logic [HOLD-1:0]       park_to_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_copy_r <= 1'b0;
    end else begin
      park_copy_r <= park_any;
    end
  end

  // Read only while park_copy_r is set
  always_ff @(posedge i_clk) begin
    park_from_r <= park;
    park_to_r   <= park_slot;
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HOLD; h++) begin
      if (park_copy_r && park_to_r[h]) begin
        for (int r = 0; r < REQUESTERS; r++) begin
          if (park_from_r[r]) begin
            hold_wdata_r[h] <= entry_wdata_r[r];
          end
        end
      end
    end
  end

  assign head_take = grant[REQUESTERS-1:0] | park;

  // Waits and their order, kept for any wait
  mcc_ma_age #(
    .REQUESTERS (REQUESTERS),
    .HOLD       (HOLD)
  ) u_age (
    .i_clk                 (i_clk),
    .i_rst_n               (i_rst_n),
    .i_now                 (i_now),
    .i_req_valid           (i_req_valid),
    .i_req_ready           (o_req_ready),
    .i_entry_valid         (entry_valid_r),
    .i_head_take           (head_take),
    .i_stamp               (req_stamp),
    .i_hold_valid          (hold_valid_r),
    .i_hold_grant          (grant[CANDIDATES-1:REQUESTERS]),
    .i_park                (park),
    .i_park_slot           (park_slot),
    .i_promote_recomp      (i_promote_recomp),
    .i_promote_recomp_age  (i_promote_recomp_age),
    .i_promote_scrub       (i_promote_scrub),
    .i_promote_scrub_age   (i_promote_scrub_age),
    .o_promote_recomp      (promote_recomp_r),
    .o_promote_scrub       (promote_scrub_r),
    .i_cand_valid          (cand_valid),
    .i_cand_promote_recomp (cand_promote_recomp),
    .i_cand_promote_scrub  (cand_promote_scrub),
    .o_wait                (cand_wait),
    .o_older               (cand_older)
  );

  // ==========================================================================
  // The issued command, a cycle later
  // ==========================================================================

  // The side data and the write data of a command are taken in the cycle
  // after its issue, through the registered grant, from the entry or held
  // row that the command left: a taken entry loads its port only at the end
  // of that cycle, and a granted row is not refilled in its grant's cycle.
  // The choice thus drives the address channels alone, and never the wide
  // write data, the check-bit encoder or a side table's pins.
  logic                     prev_issue_r;
  logic                     prev_write_r;
  logic [CANDIDATES-1:0]    prev_grant_r;
  logic [DS_ID_W-1:0]       prev_id_r;
  ds_req_t                  prev_req;
  logic [DS_DATA_W-1:0]     prev_wdata;
  logic                     aw_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_issue_r <= 1'b0;
      prev_write_r <= 1'b0;
    end else begin
      prev_issue_r <= issue;
      prev_write_r <= aw_push;
    end
  end

  // Read only while prev_issue_r is set
  always_ff @(posedge i_clk) begin
    prev_grant_r <= grant;
    prev_id_r    <= id_next;
  end

  always_comb begin
    prev_req   = '0;
    prev_wdata = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (prev_grant_r[r]) begin
        prev_req   |= entry_req_r[r];
        prev_wdata |= entry_wdata_r[r];
      end
    end
    for (int h = 0; h < HOLD; h++) begin
      if (prev_grant_r[REQUESTERS+h]) begin
        prev_req   |= hold_req_r[h];
        prev_wdata |= hold_wdata_r[h];
      end
    end
  end

  // ==========================================================================
  // ID pool
  // ==========================================================================

  logic                     rsp_valid;
  logic [DS_ID_W-1:0]       rsp_id;
  logic [IDS-1:0]           id_busy;

  mcc_ma_idpool #(
    .IDS (IDS)
  ) u_idpool (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_avail      (id_avail),
    .o_id         (id_next),
    .i_alloc      (issue),
    .i_release    (rsp_valid),
    .i_release_id (rsp_id),
    .o_busy       (id_busy)
  );

  // ==========================================================================
  // Address and write data channels
  // ==========================================================================

  logic                     ar_push;
  logic [CMD_W-1:0]         ar_data;
  logic [CMD_W-1:0]         aw_data;

  assign ar_push = issue && !issue_req.write;
  assign aw_push = issue && issue_req.write;

  mcc_ma_skid #(
    .WIDTH (CMD_W),
    .DEPTH (2)
  ) u_ar (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_space   (ar_space),
    .i_reserve (1'b0),
    .i_push    (ar_push),
    .i_data    ({id_next, issue_addr}),
    .o_valid   (o_arvalid),
    .i_ready   (i_arready),
    .o_data    (ar_data)
  );

  mcc_ma_skid #(
    .WIDTH (CMD_W),
    .DEPTH (2)
  ) u_aw (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_space   (aw_space),
    .i_reserve (1'b0),
    .i_push    (aw_push),
    .i_data    ({id_next, issue_addr}),
    .o_valid   (o_awvalid),
    .i_ready   (i_awready),
    .o_data    (aw_data)
  );

  assign {o_arid, o_araddr} = ar_data;
  assign {o_awid, o_awaddr} = aw_data;

  // W: the beat is encoded in the cycle after issue and pushed into a queue
  // of three beats whose head is the W output register, so it is offered a
  // cycle after its AW at the earliest and does not wait for the AW
  // handshake. A write is eligible while the queue has room beside the beat
  // of the write issued in the cycle before, which is pushed in this cycle;
  // neither the grant nor the encoder drives a port.
  logic [DS_USER_W-1:0]     prev_wuser;

  mcc_ck_encode u_encode (
    .i_data   (prev_wdata),
    .i_poison (prev_req.poison),
    .o_user   (prev_wuser)
  );

  mcc_ma_skid #(
    .WIDTH (WBEAT_W),
    .DEPTH (3)
  ) u_w (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_space   (w_space),
    .i_reserve (prev_write_r),
    .i_push    (prev_write_r),
    .i_data    ({prev_wuser, prev_wdata}),
    .o_valid   (o_wvalid),
    .i_ready   (i_wready),
    .o_data    ({o_wuser, o_wdata})
  );

  // Single-beat INCR bursts of 64 bytes
  assign o_arlen   = 8'd0;
  assign o_arsize  = 3'd6;
  assign o_arburst = 2'b01;
  assign o_awlen   = 8'd0;
  assign o_awsize  = 3'd6;
  assign o_awburst = 2'b01;
  assign o_wstrb   = '1;
  assign o_wlast   = 1'b1;

  // ==========================================================================
  // Responses
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rlast;
  assign unused_rlast = i_rlast;  // every read is one beat
  /* verilator lint_on UNUSEDSIGNAL */

  mcc_ma_resp u_resp (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_corr_limit    (i_cfg.corr_limit),
    .i_issue_valid   (prev_issue_r),
    .i_issue_id      (prev_id_r),
    .i_issue_tag     (prev_req.tag),
    .i_issue_burst   (prev_req.burst),
    .i_issue_ignore  (prev_req.ignore),
    .i_issue_hole    (prev_req.hole),
    .i_rvalid        (i_rvalid),
    .o_rready        (o_rready),
    .i_rhold         (i_rsp_hold),
    .i_rid           (i_rid),
    .i_rdata         (i_rdata),
    .i_ruser         (i_ruser),
    .i_rresp         (i_rresp),
    .i_bvalid        (i_bvalid),
    .o_bready        (o_bready),
    .i_bid           (i_bid),
    .i_bresp         (i_bresp),
    .o_rsp_valid     (rsp_valid),
    .o_rsp           (o_rsp),
    .o_rsp_data      (o_rsp_data),
    .o_rsp_id        (rsp_id),
    .o_dev_count     (o_dev_count),
    .o_failed        (o_failed),
    .o_ev_dev_failed (o_ev_dev_failed),
    .o_ev_corrected  (o_ev_corrected),
    .o_ev_uncorr     (o_ev_uncorr),
    .o_err_valid     (o_err_valid),
    .o_err_rec       (o_err_rec),
    .o_fail_valid    (o_fail_valid),
    .o_fail_rec      (o_fail_rec)
  );

  assign o_rsp_valid = rsp_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_reset_quiet : assert property (@(posedge i_clk)
    !i_rst_n ##1 !i_rst_n |-> o_req_ready == '0);

  // The cycle count steps by one from zero after reset, so the copy holds it
  a_one_command : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(ar_push && aw_push));

  a_issue_id_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> id_avail && !id_busy[id_next]);

  a_rid_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid |-> id_busy[i_rid]);

  a_bid_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> id_busy[i_bid]);

  // Ready only with the entry free, and a head leaves only when taken
  a_ready_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_req_ready & entry_valid_r) == '0);

  a_take_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_take & ~head_valid) == '0);

  // The stored class is the class of the stored request
  for (genvar c = 0; c < CANDIDATES; c++) begin : g_cand_checks
    a_cand_class : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_valid[c] |-> cand_cls[c] == ds_class(cand_req[c].tag.kind, cand_req[c].background));
  end

  a_park_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (park & grant[REQUESTERS-1:0]) == '0);

  a_ar_next_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ar_push && !o_arvalid) |=> o_arvalid && o_arid == $past(id_next));

  a_aw_next_cycle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aw_push && !o_awvalid) |=> o_awvalid && o_awid == $past(id_next));

  a_w_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wvalid && !i_wready) |=> o_wvalid && $stable(o_wdata) && $stable(o_wuser));

  // The command taken a cycle after issue is the one that was issued, with
  // its write data. A row granted in the cycle after its park has its data
  // still in the entry it left.
  logic [DS_DATA_W-1:0] issue_wdata;
  logic [DS_DATA_W-1:0] copy_wdata;

  always_comb begin
    issue_wdata = '0;
    copy_wdata  = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (park_from_r[r]) begin
        copy_wdata |= entry_wdata_r[r];
      end
    end
    for (int r = 0; r < REQUESTERS; r++) begin
      if (grant[r]) begin
        issue_wdata |= head_wdata[r];
      end
    end
    for (int h = 0; h < HOLD; h++) begin
      if (grant[REQUESTERS+h]) begin
        issue_wdata |= (park_copy_r && park_to_r[h]) ? copy_wdata : hold_wdata_r[h];
      end
    end
  end

  // The entry a request parked from still holds its write data in the next
  // cycle, when the row copies it
  logic [DS_DATA_W-1:0] park_wdata;

  always_comb begin
    park_wdata = '0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if (park[r]) begin
        park_wdata |= head_wdata[r];
      end
    end
  end

  a_park_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_any |=> park_copy_r && copy_wdata == $past(park_wdata));

  a_prev_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |=> prev_issue_r && prev_req == $past(issue_req) && prev_id_r == $past(id_next));

  a_prev_wdata : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_push |=> prev_write_r && prev_wdata == $past(issue_wdata));

  // A promoted command is granted in the demand class
  a_promote_class : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((grant & (cand_promote_recomp | cand_promote_scrub)) != '0) |-> !bg_slot);

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req_checks
    a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid[r] && !o_req_ready[r]) |=> i_req_valid[r] && $stable(port_req[r]));

    a_entry_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (entry_valid_r[r] && !head_take[r]) |=> entry_valid_r[r] && $stable(entry_req_r[r]));
  end
`endif

endmodule
