// ============================================================================
// mcc_ma_resp.sv : downstream responses, decode and error records
// ============================================================================

module mcc_ma_resp
  import mcc_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic [15:0]                   i_corr_limit,

  // Side table writes, a cycle after issue
  input  logic                          i_issue_valid,
  input  logic [DS_ID_W-1:0]            i_issue_id,
  input  ds_tag_t                       i_issue_tag,
  input  logic [BURST_ADDR_W-1:0]       i_issue_burst,
  input  logic [GRANULES-1:0]           i_issue_ignore,
  input  logic [GRANULES-1:0]           i_issue_hole,

  // Downstream read data and write responses
  input  logic                          i_rvalid,
  output logic                          o_rready,
  input  logic                          i_rhold,     // pause read data a cycle later
  input  logic [DS_ID_W-1:0]            i_rid,
  input  logic [DS_DATA_W-1:0]          i_rdata,
  input  logic [DS_USER_W-1:0]          i_ruser,
  input  logic [1:0]                    i_rresp,
  input  logic                          i_bvalid,
  output logic                          o_bready,
  input  logic [DS_ID_W-1:0]            i_bid,
  input  logic [1:0]                    i_bresp,

  // Broadcast responses
  output logic                          o_rsp_valid,
  output ds_rsp_t                       o_rsp,
  output logic [DS_DATA_W-1:0]          o_rsp_data,
  output logic [DS_ID_W-1:0]            o_rsp_id,

  // Codec state
  output logic [ALL_DEVICES-1:0][15:0]  o_dev_count,
  output logic [ALL_DEVICES-1:0]        o_failed,
  output logic                          o_ev_dev_failed,
  output logic                          o_ev_corrected,
  output logic                          o_ev_uncorr,

  output logic                          o_err_valid,
  output err_rec_t                      o_err_rec,
  output logic                          o_fail_valid,
  output err_rec_t                      o_fail_rec
);

  localparam int SEQS    = 4;
  localparam int SEQ_W   = $clog2(SEQS);
  localparam int IDS     = 1 << DS_ID_W;
  localparam int BSIDE_W = $bits(ds_tag_t) + BURST_ADDR_W;
  localparam int SIDE_W  = BSIDE_W + 2 * GRANULES;
  localparam int META_W  = 1 + SEQ_W + DS_ID_W;

  typedef struct packed {
    ds_tag_t                 tag;
    logic [BURST_ADDR_W-1:0] burst;
    logic [GRANULES-1:0]     ignore;
    logic [GRANULES-1:0]     hole;
  } side_t;

  typedef struct packed {
    ds_tag_t                 tag;
    logic [BURST_ADDR_W-1:0] burst;
  } bside_t;

  typedef struct packed {
    logic                    bus_error;
    logic [SEQ_W-1:0]        seq;
    logic [DS_ID_W-1:0]      id;
  } meta_t;

  // ==========================================================================
  // Side tables
  // ==========================================================================

  // The side data sit in two RAM copies so that R and B look-ups never
  // compete. The decoder takes the rank, subchannel, ignore and hole masks
  // of a read from the RAM output, with the burst in its first stage.
  //
  // The arbiter writes an entry in the cycle after it issues the command, so
  // that its choice reaches no RAM pin. The entry is in its RAM before its
  // response can be looked up: the command leaves its channel register a
  // cycle after issue at the earliest, and R or B follow the handshake of
  // their command by a cycle at least.
  side_t                   side_wdata;
  side_t                   side_r_rdata;
  bside_t                  side_b_wdata;
  bside_t                  side_b_rdata;

  logic                    r_take;
  logic                    b_take;

  assign side_wdata.tag    = i_issue_tag;
  assign side_wdata.burst  = i_issue_burst;
  assign side_wdata.ignore = i_issue_ignore;
  assign side_wdata.hole   = i_issue_hole;
  assign side_b_wdata.tag   = i_issue_tag;
  assign side_b_wdata.burst = i_issue_burst;

  mcc_ram_1r1w #(
    .DEPTH (IDS),
    .WIDTH (SIDE_W)
  ) u_side_r (
    .i_clk   (i_clk),
    .i_we    (i_issue_valid),
    .i_waddr (i_issue_id),
    .i_wdata (side_wdata),
    .i_re    (r_take),
    .i_raddr (i_rid),
    .o_rdata (side_r_rdata)
  );

  mcc_ram_1r1w #(
    .DEPTH (IDS),
    .WIDTH (BSIDE_W)
  ) u_side_b (
    .i_clk   (i_clk),
    .i_we    (i_issue_valid),
    .i_waddr (i_issue_id),
    .i_wdata (side_b_wdata),
    .i_re    (b_take),
    .i_raddr (i_bid),
    .o_rdata (side_b_rdata)
  );

  // ==========================================================================
  // Read data through the decoder
  // ==========================================================================

  logic                     ck_in_ready;
  meta_t                    ck_in_meta;
  logic                     ck_valid;
  logic [DS_DATA_W-1:0]     ck_data;
  logic [CODEWORDS-1:0]     ck_uncorr;
  logic                     ck_uncorr_checked;
  logic [CODEWORDS-1:0]     ck_poisoned;
  logic                     ck_corrected;
  logic [DEV_IDX_W-1:0]     ck_device;
  logic [15:0]              ck_syndrome;
  meta_t                    ck_meta;
  logic                     ck_valid_nxt;
  logic                     ck_late_nxt;
  meta_t                    ck_meta_nxt;
  logic [SEQ_W-1:0]         seq_r;

  // Nothing is taken while in reset. A pause asked for by the tracker pool
  // lowers RREADY from the next cycle, and so does a B that has waited
  // B_WAIT cycles behind read data (below).
  logic                     rhold_r;
  logic                     bpause_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rhold_r <= 1'b0;
    end else begin
      rhold_r <= i_rhold;
    end
  end

  assign o_rready = ck_in_ready && i_rst_n && !rhold_r && !bpause_r;
  assign r_take   = i_rvalid && o_rready;

  assign ck_in_meta.bus_error = (i_rresp == RESP_SLVERR) || (i_rresp == RESP_DECERR);
  assign ck_in_meta.seq       = seq_r;
  assign ck_in_meta.id        = i_rid;

  // The data of a bus error is not used. It is decoded as zero, a clean
  // codeword, so that it never counts as a device correction.
  logic [DS_DATA_W-1:0]     ck_in_data;
  logic [DS_USER_W-1:0]     ck_in_user;

  assign ck_in_data = ck_in_meta.bus_error ? '0 : i_rdata;
  assign ck_in_user = ck_in_meta.bus_error ? '0 : i_ruser;

  mcc_chipkill #(
    .META_W (META_W)
  ) u_chipkill (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_corr_limit    (i_corr_limit),
    .i_valid         (r_take),
    .o_in_ready      (ck_in_ready),
    .i_data          (ck_in_data),
    .i_user          (ck_in_user),
    .i_s1_subch      (side_r_rdata.burst[MAP_SUBCH_BIT-6]),
    .i_s1_rank       (side_r_rdata.burst[MAP_RANK_BIT-6]),
    .i_s1_ignore     (side_r_rdata.ignore),
    .i_s1_hole       (side_r_rdata.hole),
    .i_meta          (ck_in_meta),
    .o_valid         (ck_valid),
    .o_data          (ck_data),
    .o_uncorr        (ck_uncorr),
    .o_uncorr_checked(ck_uncorr_checked),
    .o_poisoned      (ck_poisoned),
    .o_corrected     (ck_corrected),
    .o_device        (ck_device),
    .o_syndrome      (ck_syndrome),
    .o_meta          (ck_meta),
    .o_valid_nxt     (ck_valid_nxt),
    .o_late_nxt      (ck_late_nxt),
    .o_meta_nxt      (ck_meta_nxt),
    .o_dev_count     (o_dev_count),
    .o_failed        (o_failed),
    .o_ev_dev_failed (o_ev_dev_failed)
  );

  // Side data of bursts inside the decoder, by sequence number. The entry
  // of the burst taken last cycle is still on the RAM output, so it is
  // bypassed for a clean burst that leaves after one cycle.
  // Their masks are not read here; synthesis drops those bits
  /* verilator lint_off UNUSEDSIGNAL */
  side_t [SEQS-1:0]         seq_side_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     fill_r;
  logic [SEQ_W-1:0]         fill_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r  <= '0;
      fill_r <= 1'b0;
    end else begin
      if (r_take) begin
        seq_r <= seq_r + 1'b1;
      end
      fill_r <= r_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      fill_seq_r <= seq_r;
    end
    if (fill_r) begin
      seq_side_r[fill_seq_r] <= side_r_rdata;
    end
  end

  // Side data of the burst leaving next cycle: the RAM output when its entry
  // is still there (rsp_ram_nxt), else its table entry as written by then
  logic                     rsp_ram_nxt;
  bside_t                   late_side_nxt;

  assign rsp_ram_nxt = ck_valid_nxt && r_take && (ck_meta_nxt.seq == seq_r);

  always_comb begin
    if (fill_r && fill_seq_r == ck_meta_nxt.seq) begin
      late_side_nxt.tag   = side_r_rdata.tag;
      late_side_nxt.burst = side_r_rdata.burst;
    end else begin
      late_side_nxt.tag   = seq_side_r[ck_meta_nxt.seq].tag;
      late_side_nxt.burst = seq_side_r[ck_meta_nxt.seq].burst;
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic                     b1_valid_r;
  logic [DS_ID_W-1:0]       b1_id_r;
  logic                     b1_error_r;
  logic                     b1_move;
  logic                     b2_valid_nxt;
  logic                     b2_valid_r;
  logic [DS_ID_W-1:0]       b2_id_nxt;
  logic [DS_ID_W-1:0]       b2_id_r;
  logic                     b2_error_nxt;
  logic                     b2_error_r;
  bside_t                   b2_side_nxt;
  bside_t                   b2_side_r;
  logic                     b2_out;

  // Decoded read data has the broadcast; B waits in stage 2 behind it.
  // Read data in every cycle would hold a B for as long as the R channel
  // stays busy, so once a B has waited B_WAIT cycles the read data pause
  // from the next cycle until it has gone. The decoder then empties within
  // three cycles, so a B waits at most B_WAIT + 3 cycles in stage 2.
  localparam int B_WAIT   = 4;
  localparam int B_MAX    = B_WAIT + 3;
  localparam int BWAIT_W  = $clog2(B_MAX + 1);

  logic [BWAIT_W-1:0]       bwait_r;

  assign b2_out   = b2_valid_r && !ck_valid;
  assign b1_move  = b1_valid_r && (!b2_valid_r || b2_out);
  assign o_bready = (!b1_valid_r || b1_move) && i_rst_n;
  assign b_take   = i_bvalid && o_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
    end else begin
      if (b_take) begin
        b1_valid_r <= 1'b1;
      end else if (b1_move) begin
        b1_valid_r <= 1'b0;
      end
      if (b1_move) begin
        b2_valid_r <= 1'b1;
      end else if (b2_out) begin
        b2_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bwait_r  <= '0;
      bpause_r <= 1'b0;
    end else begin
      if (!b2_valid_r || b2_out) begin
        bwait_r <= '0;
      end else if (bwait_r != BWAIT_W'(B_MAX)) begin
        bwait_r <= bwait_r + 1'b1;
      end
      bpause_r <= b2_valid_r && !b2_out && (bwait_r >= BWAIT_W'(B_WAIT - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      b1_id_r    <= i_bid;
      b1_error_r <= (i_bresp == RESP_SLVERR) || (i_bresp == RESP_DECERR);
    end
    if (b1_move) begin
      b2_id_r    <= b1_id_r;
      b2_error_r <= b1_error_r;
      b2_side_r  <= side_b_rdata;
    end
  end

  // Stage 2 as it will be next cycle, for the broadcast registers
  assign b2_valid_nxt = b1_move || (b2_valid_r && !b2_out);
  assign b2_id_nxt    = b1_move ? b1_id_r : b2_id_r;
  assign b2_error_nxt = b1_move ? b1_error_r : b2_error_r;
  assign b2_side_nxt  = b1_move ? side_b_rdata : b2_side_r;

  // ==========================================================================
  // Broadcast
  // ==========================================================================

  // The broadcast leaves registers: each takes what leaves next cycle, and
  // the side data of a clean burst from stage 1 comes from the RAM output
  logic                     rsp_valid_r;
  logic                     rsp_write_r;
  logic                     rsp_error_nxt;
  logic                     rsp_error_r;
  logic                     rsp_ram_r;
  logic [DS_ID_W-1:0]       rsp_id_nxt;
  logic [DS_ID_W-1:0]       rsp_id_r;
  bside_t                   rsp_side_nxt;
  bside_t                   rsp_side_r;

  assign rsp_error_nxt = ck_valid_nxt ? ck_meta_nxt.bus_error : b2_error_nxt;
  assign rsp_id_nxt    = ck_valid_nxt ? ck_meta_nxt.id : b2_id_nxt;
  assign rsp_side_nxt  = ck_late_nxt ? late_side_nxt : b2_side_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_write_r <= 1'b1;
      rsp_ram_r   <= 1'b0;
    end else begin
      rsp_valid_r <= ck_valid_nxt || b2_valid_nxt;
      rsp_write_r <= !ck_valid_nxt;
      rsp_ram_r   <= rsp_ram_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_error_r <= rsp_error_nxt;
    rsp_id_r    <= rsp_id_nxt;
    rsp_side_r  <= rsp_side_nxt;
  end

  // The decoder's flags are zero unless a burst leaves its stage 3
  always_comb begin
    o_rsp                = '0;
    o_rsp.tag            = rsp_ram_r ? side_r_rdata.tag : rsp_side_r.tag;
    o_rsp.write          = rsp_write_r;
    o_rsp.bus_error      = rsp_error_r;
    o_rsp.burst          = rsp_ram_r ? side_r_rdata.burst : rsp_side_r.burst;
    o_rsp.uncorr         = ck_uncorr;
    o_rsp.uncorr_checked = ck_uncorr_checked;
    o_rsp.poisoned       = ck_poisoned;
    o_rsp.corrected      = ck_corrected;
    o_rsp.device         = ck_device;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_data  = ck_data;
  assign o_rsp_id    = rsp_id_r;

  // Codewords left out of the device check (marked lines, stale holes) do
  // not count
  logic                     rd_uncorr;
  logic                     rd_corrected;

  assign rd_uncorr     = ck_valid && ck_uncorr_checked;
  assign rd_corrected  = ck_valid && ck_corrected;

  assign o_ev_corrected = rd_corrected;
  assign o_ev_uncorr    = rd_uncorr;

  // ==========================================================================
  // Error records
  // ==========================================================================

  err_rec_t                 rsp_rec;
  logic                     rsp_event;

  always_comb begin
    rsp_rec           = '0;
    rsp_rec.dram_addr = {o_rsp.burst, 6'b0};
    rsp_event         = 1'b0;
    if (o_rsp_valid && o_rsp.bus_error) begin
      rsp_rec.kind = ERR_DS_RESP;
      rsp_event    = 1'b1;
    end else if (rd_uncorr) begin
      rsp_rec.kind     = ERR_UNCORRECTABLE;
      rsp_rec.syndrome = ck_syndrome;
      rsp_event        = 1'b1;
    end else if (rd_corrected) begin
      rsp_rec.kind     = ERR_CORRECTED;
      rsp_rec.syndrome = ck_syndrome;
      rsp_rec.device   = dev_global(o_rsp.burst[MAP_SUBCH_BIT-6],
                                    o_rsp.burst[MAP_RANK_BIT-6], ck_device);
      rsp_event        = 1'b1;
    end
  end

  // A device fails the cycle after the corrected burst that reached the
  // limit leaves the decoder, so that burst's address and syndrome are kept
  // for the failure record
  logic [ALL_DEVICES-1:0]   failed_prev_r;
  logic [ALL_DEVICES-1:0]   failed_new;
  logic [ALL_DEV_W-1:0]     failed_index;
  logic [BURST_ADDR_W-1:0]  corr_burst_r;
  logic [15:0]              corr_syndrome_r;
  logic                     fail_event;
  err_rec_t                 fail_rec;

  assign failed_new = o_failed & ~failed_prev_r;
  assign fail_event = (failed_new != '0);

  always_comb begin
    failed_index = '0;
    for (int d = ALL_DEVICES - 1; d >= 0; d--) begin
      if (failed_new[d]) begin
        failed_index = ALL_DEV_W'(d);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_prev_r <= '0;
    end else begin
      failed_prev_r <= o_failed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_corrected) begin
      corr_burst_r    <= o_rsp.burst;
      corr_syndrome_r <= ck_syndrome;
    end
  end

  // Response record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_valid <= 1'b0;
    end else begin
      o_err_valid <= rsp_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_event) begin
      o_err_rec <= rsp_rec;
    end
  end

  // Failure record, beside the response record of the next burst. The log
  // writes it first, so it directly follows the record of the burst that
  // reached the limit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fail_valid <= 1'b0;
    end else begin
      o_fail_valid <= fail_event;
    end
  end

  always_comb begin
    fail_rec           = '0;
    fail_rec.kind      = ERR_DEV_FAILED;
    fail_rec.device    = failed_index;
    fail_rec.dram_addr = {corr_burst_r, 6'b0};
    fail_rec.syndrome  = corr_syndrome_r;
  end

  always_ff @(posedge i_clk) begin
    if (fail_event) begin
      o_fail_rec <= fail_rec;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Side data of a burst must not be overwritten while it is decoded
  logic [SEQS-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      for (int s = 0; s < SEQS; s++) begin
        if (r_take && seq_r == SEQ_W'(s)) begin
          inflight_r[s] <= 1'b1;
        end else if (ck_valid && ck_meta.seq == SEQ_W'(s)) begin
          inflight_r[s] <= 1'b0;
        end
      end
    end
  end

  a_seq_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_take |-> !inflight_r[seq_r]);

  a_seq_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ck_valid |-> inflight_r[ck_meta.seq]);

  a_b_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b2_valid_r && !b2_out) |=> b2_valid_r && $stable(b2_id_r));

  // A B leaves stage 2 within B_MAX cycles however busy the read data are
  a_b_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b2_valid_r && bwait_r == BWAIT_W'(B_MAX) |-> b2_out);

  // Read data pause only for a B that has waited
  a_b_pause : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bpause_r |-> $past(b2_valid_r && !b2_out && bwait_r >= BWAIT_W'(B_WAIT - 1)));

  a_reset_quiet : assert property (@(posedge i_clk)
    !i_rst_n |-> !o_rready && !o_bready);

  // A response never looks up the entry that is written in its cycle, so
  // every look-up finds the entry of its command
  a_side_r_written : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (r_take && i_issue_valid) |-> i_rid != i_issue_id);

  a_side_b_written : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (b_take && i_issue_valid) |-> i_bid != i_issue_id);

  a_one_failure : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(failed_new));

  // The broadcast registers hold what the decoder and stage 2 show
  bside_t shown_side;

  always_comb begin
    if (!ck_valid) begin
      shown_side = b2_side_r;
    end else if (fill_r && ck_meta.seq == fill_seq_r) begin
      shown_side.tag   = side_r_rdata.tag;
      shown_side.burst = side_r_rdata.burst;
    end else begin
      shown_side.tag   = seq_side_r[ck_meta.seq].tag;
      shown_side.burst = seq_side_r[ck_meta.seq].burst;
    end
  end

  // Unknowns before the first B compare as equal
  a_rsp_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid === (ck_valid || b2_out));

  a_rsp_kind : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp.write === !ck_valid
    && o_rsp_id === (ck_valid ? ck_meta.id : b2_id_r)
    && o_rsp.bus_error === (ck_valid ? ck_meta.bus_error : b2_error_r));

  a_rsp_side : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp.tag === shown_side.tag && o_rsp.burst === shown_side.burst);
`endif

endmodule
