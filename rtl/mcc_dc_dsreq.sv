// ============================================================================
// mcc_dc_dsreq.sv : descriptor cache fill and write-back requests
// ============================================================================

module mcc_dc_dsreq
  import mcc_pkg::*;
#(
  parameter int  ENTRIES     = 136,
  parameter int  WBQ_ENTRIES = 4,
  localparam int ENT_W       = $clog2(ENTRIES),
  localparam int WBQ_IDX_W   = $clog2(WBQ_ENTRIES),
  localparam int PF_IDX_W    = $clog2(PF_ENTRIES),
  localparam int MARK_ID     = ENTRIES
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_clear,
  input  logic [AGE_W-1:0]           i_now,
  input  logic [BURST_ADDR_W-1:0]    i_desc_base,

  // Demand fills of the MSHRs
  input  logic                       i_mfill_valid,
  input  logic [ENT_W-1:0]           i_mfill_id,
  input  logic [SEG_W-1:0]           i_mfill_seg,
  input  logic [AGE_W-1:0]           i_mfill_age,
  output logic                       o_mfill_take,

  // The mark's own read, held while a write-back of its segment is out
  input  logic                       i_mark_rd_valid,
  input  logic                       i_mark_rd_hold,
  input  logic [SEG_W-1:0]           i_mark_rd_seg,
  input  logic [AGE_W-1:0]           i_mark_rd_age,
  output logic                       o_mark_rd_take,

  // Write-backs
  input  logic                       i_wbq_valid,
  input  logic [WBQ_IDX_W-1:0]       i_wbq_id,
  input  logic [SEG_W-1:0]           i_wbq_seg,
  input  logic [AGE_W-1:0]           i_wbq_age,
  input  desc_t                      i_wbq_desc,
  output logic                       o_wbq_take,

  // Prefetch fills
  input  logic                       i_pf_valid,
  input  logic [PF_IDX_W-1:0]        i_pf_id,
  input  logic [SEG_W-1:0]           i_pf_seg,
  input  logic                       i_pf_promoted,
  input  logic [AGE_W-1:0]           i_pf_age,
  output logic                       o_pf_take,

  // Downstream request and the responses that close it
  output logic                       o_ds_valid,
  input  logic                       i_ds_ready,
  output ds_req_t                    o_ds_req,
  output logic [DS_DATA_W-1:0]       o_ds_wdata,
  input  logic                       i_rsp_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ds_rsp_t                    i_rsp  // only the tag and write flag, for the assertions
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic                      ds_valid_r;
  ds_req_t                   ds_req_r;
  desc_t                     ds_wdata_r;
  logic                      ds_load;
  logic                      mark_rd_go;

  // Interface 2.5: no descriptor write is outstanding together with another
  // command to its burst. The write-back queue offers only entries with no
  // prefetch fill or mark read of their segment outstanding, and prefetch
  // fills and the mark read wait while a write-back of their segment is
  // queued or outstanding. A demand fill is never requested while its
  // segment is in the write-back queue (section 4.2 of the Microarchitecture
  // document), and a segment with a demand fill outstanding is not cached,
  // so it is never written back. A victim or flushed segment is cached, so
  // the only prefetch read of it that can be out is one that a mark dropped.
  assign mark_rd_go = i_mark_rd_valid && !i_mark_rd_hold;

  assign ds_load        = !ds_valid_r || i_ds_ready;
  assign o_mfill_take   = ds_load && i_mfill_valid;
  assign o_mark_rd_take = ds_load && !i_mfill_valid && mark_rd_go;
  assign o_wbq_take     = ds_load && !i_mfill_valid && !mark_rd_go && i_wbq_valid;
  assign o_pf_take      = ds_load && !i_mfill_valid && !mark_rd_go && !i_wbq_valid && i_pf_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ds_valid_r <= 1'b0;
    end else if (ds_load) begin
      ds_valid_r <= i_mfill_valid || mark_rd_go || i_wbq_valid || i_pf_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ds_load) begin
      ds_req_r <= '0;
      if (i_mfill_valid) begin
        ds_req_r.burst     <= i_desc_base + BURST_ADDR_W'(i_mfill_seg);
        ds_req_r.tag.kind  <= TAG_DESC;
        ds_req_r.tag.index <= TAG_IDX_W'(i_mfill_id);
        ds_req_r.age       <= i_mfill_age;
      end else if (mark_rd_go) begin
        ds_req_r.burst     <= i_desc_base + BURST_ADDR_W'(i_mark_rd_seg);
        ds_req_r.tag.kind  <= TAG_DESC;
        ds_req_r.tag.index <= TAG_IDX_W'(MARK_ID);
        ds_req_r.age       <= i_mark_rd_age;
      end else if (i_wbq_valid) begin
        ds_req_r.write     <= 1'b1;
        ds_req_r.burst     <= i_desc_base + BURST_ADDR_W'(i_wbq_seg);
        ds_req_r.tag.kind  <= TAG_DESC;
        ds_req_r.tag.index <= TAG_IDX_W'(i_wbq_id);
        ds_req_r.age       <= i_wbq_age;
      end else begin
        ds_req_r.burst      <= i_desc_base + BURST_ADDR_W'(i_pf_seg);
        ds_req_r.tag.kind   <= TAG_PF;
        ds_req_r.tag.index  <= TAG_IDX_W'(i_pf_id);
        ds_req_r.background <= !i_pf_promoted;
        ds_req_r.age        <= i_pf_promoted ? i_pf_age : i_now;
      end
      ds_wdata_r <= i_wbq_desc;
    end
  end

  assign o_ds_valid = ds_valid_r;
  assign o_ds_req   = ds_req_r;
  assign o_ds_wdata = ds_wdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ds_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_ds_valid && !i_ds_ready |=> o_ds_valid && $stable(o_ds_req) && $stable(o_ds_wdata));

  // Descriptor bursts with a command outstanding, by tag, from the request's
  // handshake to its response (Interface 2.5)
  localparam int ORD_DESC_W = $clog2(ENTRIES + 1);

  logic [ENTRIES:0]                         ord_desc_rd_r;
  logic [ENTRIES:0][BURST_ADDR_W-1:0]       ord_desc_burst_r;
  logic [PF_ENTRIES-1:0]                    ord_pf_rd_r;
  logic [PF_ENTRIES-1:0][BURST_ADDR_W-1:0]  ord_pf_burst_r;
  logic [WBQ_ENTRIES-1:0]                   ord_wr_r;
  logic [WBQ_ENTRIES-1:0][BURST_ADDR_W-1:0] ord_wr_burst_r;
  logic                                     ord_issue;
  logic                                     ord_rd_same;
  logic                                     ord_wr_same;

  assign ord_issue = o_ds_valid && i_ds_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ord_desc_rd_r <= '0;
      ord_pf_rd_r   <= '0;
      ord_wr_r      <= '0;
    end else begin
      if (i_rsp_valid && i_rsp.tag.kind == TAG_DESC && i_rsp.write) begin
        ord_wr_r[WBQ_IDX_W'(i_rsp.tag.index)] <= 1'b0;
      end
      if (i_rsp_valid && i_rsp.tag.kind == TAG_DESC && !i_rsp.write) begin
        ord_desc_rd_r[ORD_DESC_W'(i_rsp.tag.index)] <= 1'b0;
      end
      if (i_rsp_valid && i_rsp.tag.kind == TAG_PF && !i_rsp.write) begin
        ord_pf_rd_r[PF_IDX_W'(i_rsp.tag.index)] <= 1'b0;
      end
      if (ord_issue && o_ds_req.write) begin
        ord_wr_r[WBQ_IDX_W'(o_ds_req.tag.index)]       <= 1'b1;
        ord_wr_burst_r[WBQ_IDX_W'(o_ds_req.tag.index)] <= o_ds_req.burst;
      end
      if (ord_issue && !o_ds_req.write && o_ds_req.tag.kind == TAG_DESC) begin
        ord_desc_rd_r[ORD_DESC_W'(o_ds_req.tag.index)]    <= 1'b1;
        ord_desc_burst_r[ORD_DESC_W'(o_ds_req.tag.index)] <= o_ds_req.burst;
      end
      if (ord_issue && !o_ds_req.write && o_ds_req.tag.kind == TAG_PF) begin
        ord_pf_rd_r[PF_IDX_W'(o_ds_req.tag.index)]    <= 1'b1;
        ord_pf_burst_r[PF_IDX_W'(o_ds_req.tag.index)] <= o_ds_req.burst;
      end
    end
  end

  always_comb begin
    ord_rd_same = 1'b0;
    ord_wr_same = 1'b0;
    for (int k = 0; k <= ENTRIES; k++) begin
      if (ord_desc_rd_r[k] && ord_desc_burst_r[k] == o_ds_req.burst) begin
        ord_rd_same = 1'b1;
      end
    end
    for (int k = 0; k < PF_ENTRIES; k++) begin
      if (ord_pf_rd_r[k] && ord_pf_burst_r[k] == o_ds_req.burst) begin
        ord_rd_same = 1'b1;
      end
    end
    for (int k = 0; k < WBQ_ENTRIES; k++) begin
      if (ord_wr_r[k] && ord_wr_burst_r[k] == o_ds_req.burst) begin
        ord_wr_same = 1'b1;
      end
    end
  end

  a_ds_write_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ord_issue && o_ds_req.write |-> !ord_rd_same && !ord_wr_same);
  a_ds_read_after_write : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    ord_issue && !o_ds_req.write |-> !ord_wr_same);
`endif

endmodule
