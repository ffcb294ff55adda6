// ============================================================================
// mcc_scrubber.sv : patrol scrub over descriptors and live bursts
// ============================================================================

module mcc_scrubber
  import mcc_pkg::*;
#(
  parameter int TRACKERS = 128
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic [AGE_W-1:0]        i_now,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                    i_cfg,          // scrub fields only
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                    i_pause,        // flush, init or deallocate
  input  logic                    i_init_done,

  // Downstream reads (TAG_SCRUB)
  output logic                    o_ds_valid,
  input  logic                    i_ds_ready,
  output ds_req_t                 o_ds_req,
  input  logic                    i_rsp_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ds_rsp_t                 i_rsp,          // tag, burst and error fields
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [DS_DATA_W-1:0]    i_rsp_data,

  // Scrub rewrites and descriptor fixes through the descriptor pipeline
  output logic                    o_bg_valid,
  input  logic                    i_bg_ready,
  output pipe_req_t               o_bg_req,

  // Scrub slot: the pipeline has passed its operation, the burst check holds it
  input  logic                    i_fix_looked,
  input  logic                    i_fix_held,

  output logic                    o_err_valid,
  input  logic                    i_err_ready,
  output err_rec_t                o_err_rec
);

  localparam int BURSTS_PER_SEG = 32;
  localparam int BURST_IDX_W    = 5;

  // Tag index of a scrub read: the descriptor, or a data burst
  localparam logic [TAG_IDX_W-1:0] INDEX_DESC = 8'd0;
  localparam logic [TAG_IDX_W-1:0] INDEX_DATA = 8'd1;

  typedef enum logic [2:0] {
    ST_DESC,         // wait for the slot, read the descriptor
    ST_DESC_WAIT,
    ST_BURST,        // wait for the slot, read the next live burst
    ST_BURST_WAIT,
    ST_REPORT        // hand over a fix or an error record
  } state_e;

  state_e                         state_r;
  logic [SEG_W-1:0]               seg_r;
  logic [CHUNKS_PER_SEG-1:0][CHUNK_W-1:0] chunk_r;
  logic [BURSTS_PER_SEG-1:0]      live_r;
  logic [BURSTS_PER_SEG-1:0][GRANULES-1:0] gran_live_r;
  logic [BURST_IDX_W-1:0]         burst_idx_r;
  logic [23:0]                    timer_r;
  logic                           slot_due;
  logic                           go;

  // ==========================================================================
  // Rate
  // ==========================================================================

  assign slot_due = (timer_r >= i_cfg.scrub_interval);
  assign go       = slot_due && i_cfg.scrub_en && i_init_done && !i_pause && (i_cfg.capacity != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
    end else if (o_ds_valid && i_ds_ready) begin
      timer_r <= '0;
    end else if (timer_r != '1) begin
      timer_r <= timer_r + 1'b1;
    end
  end

  // ==========================================================================
  // Live bursts of a descriptor
  // ==========================================================================

  // Bursts that hold a granule below the tail and have a chunk
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                     rsp_desc;  // chunks and tail only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BURSTS_PER_SEG-1:0] rsp_live;

  assign rsp_desc = desc_t'(i_rsp_data);

  always_comb begin
    for (int i = 0; i < BURSTS_PER_SEG; i++) begin
      rsp_live[i] = (TAIL_W'(8 * i) < rsp_desc.tail) && (rsp_desc.chunk[i / 8] != '0);
    end
  end

  // Granules of live lines in every burst, for the decoder's hole mask
  logic [BURSTS_PER_SEG-1:0][GRANULES-1:0] rsp_gran_live;

  always_comb begin
    rsp_gran_live = '0;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      for (int g = 0; g < GRANULES; g++) begin
        if (rsp_desc.code[l] != 3'd0 && GRAN_W'(g) >= GRAN_W'(rsp_desc.offset[l][2:0])
            && GRAN_W'(g) < GRAN_W'(rsp_desc.offset[l][2:0])
                            + enc_granules(enc_e'(rsp_desc.code[l]))) begin
          rsp_gran_live[rsp_desc.offset[l][OFFSET_W-1:3]][g] = 1'b1;
        end
      end
    end
  end

  logic [BURSTS_PER_SEG-1:0] next_live;
  logic [BURST_IDX_W-1:0]    next_idx;

  always_comb begin
    next_live = live_r & (live_r - 1'b1);
    next_idx  = '0;
    for (int i = BURSTS_PER_SEG - 1; i >= 0; i--) begin
      if (live_r[i]) begin
        next_idx = BURST_IDX_W'(i);
      end
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  logic                 own_rsp;
  logic                 rsp_uncorr;
  logic                 rsp_fixable;
  logic                 report_fix_r;
  logic                 report_err_r;
  pipe_op_e             report_op_r;
  logic [BURST_ADDR_W-1:0] report_burst_r;
  logic                 last_seg;
  logic                 offer_r;
  logic                 take;
  logic [AGE_W-1:0]     age_r;
  logic [BURST_ADDR_W-1:0] req_burst_r;
  logic [GRANULES-1:0]  req_hole_r;

  assign take = offer_r && i_ds_ready;

  // A fix goes out only once the previous one has left the pipeline and
  // released the reserved slot, so it never waits at the burst check. The
  // descriptor cache reports the lookup in the cycle the fix's burst
  // operation reaches the tracker pool, which reports the slot held from that
  // cycle on; the held flag is registered here, so a fix stays out until the
  // cycle after that.
  logic fix_out_r;
  logic fix_held_r;
  logic fix_busy;
  logic bg_take;

  assign fix_busy = fix_out_r || fix_held_r;
  assign bg_take  = o_bg_valid && i_bg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_held_r <= 1'b0;
    end else begin
      fix_held_r <= i_fix_held;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_out_r <= 1'b0;
    end else if (bg_take) begin
      fix_out_r <= 1'b1;
    end else if (i_fix_looked) begin
      fix_out_r <= 1'b0;
    end
  end

  assign own_rsp     = i_rsp_valid && (i_rsp.tag.kind == TAG_SCRUB) && !i_rsp.write;
  assign rsp_uncorr  = i_rsp.uncorr_checked;
  assign rsp_fixable = i_rsp.corrected && !rsp_uncorr && !i_rsp.bus_error;
  assign last_seg    = (seg_r + 1'b1 >= i_cfg.capacity);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_DESC;
      seg_r        <= '0;
      live_r       <= '0;
      report_fix_r <= 1'b0;
      report_err_r <= 1'b0;
    end else begin
      case (state_r)
        ST_DESC: begin
          if (take) begin
            state_r <= ST_DESC_WAIT;
          end else if (!offer_r && seg_r >= i_cfg.capacity) begin
            seg_r <= '0;
          end
        end

        ST_DESC_WAIT: begin
          if (own_rsp) begin
            // An unreadable descriptor leaves its bursts unscrubbed this pass
            live_r         <= (rsp_uncorr || i_rsp.bus_error) ? '0 : rsp_live;
            chunk_r        <= rsp_desc.chunk;
            gran_live_r    <= rsp_gran_live;
            report_fix_r   <= rsp_fixable;
            report_err_r   <= rsp_uncorr && !i_rsp.bus_error;
            report_op_r    <= OP_DESC_FIX;
            report_burst_r <= i_rsp.burst;
            state_r        <= ST_REPORT;
          end
        end

        ST_BURST: begin
          if (take) begin
            burst_idx_r <= next_idx;
            live_r      <= next_live;
            state_r     <= ST_BURST_WAIT;
          end else if (live_r == '0) begin
            seg_r   <= last_seg ? '0 : seg_r + 1'b1;
            state_r <= ST_DESC;
          end
        end

        ST_BURST_WAIT: begin
          if (own_rsp) begin
            report_fix_r   <= rsp_fixable;
            report_err_r   <= rsp_uncorr && !i_rsp.bus_error;
            report_op_r    <= OP_SCRUB_FIX;
            report_burst_r <= i_rsp.burst;
            state_r        <= ST_REPORT;
          end
        end

        ST_REPORT: begin
          if (bg_take) begin
            report_fix_r <= 1'b0;
          end
          if (report_err_r && i_err_ready) begin
            report_err_r <= 1'b0;
          end
          if ((!report_fix_r || bg_take) && (!report_err_r || i_err_ready)) begin
            state_r <= ST_BURST;
          end
        end

        default: state_r <= ST_DESC;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    o_ds_req            = '0;
    o_ds_req.write      = 1'b0;
    o_ds_req.tag.kind   = TAG_SCRUB;
    o_ds_req.background = 1'b1;
    o_ds_req.age        = age_r;
    o_ds_req.burst      = req_burst_r;
    o_ds_req.hole       = req_hole_r;
    if (state_r == ST_DESC) begin
      o_ds_req.tag.index = INDEX_DESC;
    end else begin
      o_ds_req.tag.index = INDEX_DATA;
    end
  end

  // A read is offered once its slot is due and stays offered until taken.
  // Its burst is registered with the offer, so the descriptor base addition
  // stays off the arbiter's request path into its side table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r <= 1'b0;
    end else if (take) begin
      offer_r <= 1'b0;
    end else if (!offer_r && go
                 && ((state_r == ST_DESC && seg_r < i_cfg.capacity)
                     || (state_r == ST_BURST && live_r != '0))) begin
      offer_r     <= 1'b1;
      age_r       <= i_now;
      req_burst_r <= (state_r == ST_DESC) ? i_cfg.desc_base + BURST_ADDR_W'(seg_r)
                                          : {chunk_r[next_idx[4:3]], next_idx[2:0]};
      req_hole_r  <= (state_r == ST_DESC) ? '0 : ~gran_live_r[next_idx];
    end
  end

  assign o_ds_valid = offer_r;

  // The read holds its stamp while it is offered, and its data may come back
  // late and its fix wait for the previous one to leave the slot, past a
  // wrap of the count. The slot's stamp is therefore kept here from the
  // read's first offered cycle, as a stored stamp is kept, until the fix is
  // offered. An offered fix holds it, and the descriptor cache keeps it from
  // then on while the offer waits.
  logic             ds_hold_r;
  logic [AGE_W-1:0] slot_age;
  logic [AGE_W-1:0] slot_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ds_hold_r <= 1'b0;
    end else begin
      ds_hold_r <= offer_r && !i_ds_ready;
    end
  end

  assign slot_age = (offer_r && !ds_hold_r) ? age_r : slot_age_r;

  // Kept stamp of the scrub slot
  always_ff @(posedge i_clk) begin
    if (!(o_bg_valid && !i_bg_ready)) begin
      slot_age_r <= age_keep(i_now, slot_age);
    end
  end

  always_comb begin
    o_bg_req      = '0;
    o_bg_req.op   = report_op_r;
    o_bg_req.slot = SLOT_W'(TRACKERS + RSV_SCRUB);
    o_bg_req.seg  = seg_r;
    o_bg_req.line = (report_op_r == OP_SCRUB_FIX) ? burst_idx_r : '0;
    o_bg_req.age  = slot_age_r;
  end

  assign o_bg_valid = (state_r == ST_REPORT) && report_fix_r && !fix_busy;

  always_comb begin
    o_err_rec           = '0;
    o_err_rec.kind      = ERR_SCRUB_UNCORR;
    o_err_rec.host_addr = {seg_r, 11'b0};
    o_err_rec.dram_addr = {report_burst_r, 6'b0};
  end

  assign o_err_valid = (state_r == ST_REPORT) && report_err_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ds_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ds_valid && !i_ds_ready) |=> o_ds_valid && $stable(o_ds_req));

  a_desc_no_hole : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ds_valid && o_ds_req.tag.index == INDEX_DESC |-> o_ds_req.hole == '0);

  a_bg_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bg_valid && !i_bg_ready) |=> o_bg_valid && $stable(o_bg_req));

  // A new fix offer shows a kept stamp, however long its read's data and the
  // slot took. The descriptor cache keeps it from then on while it waits.
  logic bg_hold_r;

  always_ff @(posedge i_clk) begin
    bg_hold_r <= i_rst_n && o_bg_valid && !i_bg_ready;
  end

  a_bg_age_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bg_valid && !bg_hold_r) |-> AGE_W'(i_now - o_bg_req.age) <= AGE_W'(AGE_CLAMP));

  a_one_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ds_valid && i_ds_ready) |-> (state_r == ST_DESC || state_r == ST_BURST));

  a_rsp_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_rsp |-> (state_r == ST_DESC_WAIT || state_r == ST_BURST_WAIT));

  a_fix_looked_out : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fix_looked |-> fix_out_r);

  a_fix_slot_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bg_take |-> !fix_out_r && !i_fix_held);
`endif

endmodule
