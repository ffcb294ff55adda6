// ============================================================================
// mcc_bw_merge.sv : partial-write byte merge for the burst writer
// ============================================================================

module mcc_bw_merge
  import mcc_pkg::*;
#(
  parameter int TRACKERS = 128,
  parameter int ENTRIES  = 2,
  localparam int HSLOT_W = $clog2(TRACKERS)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Oldest slot with its old line captured
  input  logic                   i_pend_valid,
  input  logic [HSLOT_W-1:0]     i_pend_slot,
  output logic                   o_take,

  // Write buffer read, granted whenever o_take is set
  output logic                   o_wbuf_re,
  output logic [HSLOT_W-1:0]     o_wbuf_slot,
  input  logic [HOST_DATA_W-1:0] i_wbuf_data,
  input  logic [HOST_STRB_W-1:0] i_wbuf_strb,

  // Old line from the host port read buffer
  output logic                   o_rb_valid,
  input  logic                   i_rb_ready,
  output logic [HSLOT_W-1:0]     o_rb_slot,
  input  logic                   i_rb_data_valid,
  input  logic [HOST_DATA_W-1:0] i_rb_data,

  // Merged line to the tracker pool
  output logic                   o_mrg_valid,
  input  logic                   i_mrg_ready,
  output logic [HSLOT_W-1:0]     o_mrg_slot,
  output logic [HOST_DATA_W-1:0] o_mrg_data
);

  localparam int PTR_W = $clog2(ENTRIES);
  localparam int CNT_W = $clog2(ENTRIES + 1);

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  logic [HSLOT_W-1:0]     slot_r     [ENTRIES];
  logic [HOST_DATA_W-1:0] new_data_r [ENTRIES];
  logic [HOST_STRB_W-1:0] new_strb_r [ENTRIES];
  logic [HOST_DATA_W-1:0] old_data_r [ENTRIES];
  logic [ENTRIES-1:0]     has_new_r;
  logic [ENTRIES-1:0]     has_old_r;

  logic [PTR_W-1:0] take_ptr_r;
  logic [PTR_W-1:0] rb_ptr_r;
  logic [PTR_W-1:0] old_ptr_r;
  logic [PTR_W-1:0] out_ptr_r;
  logic [CNT_W-1:0] used_r;
  logic [CNT_W-1:0] rb_left_r;
  logic [CNT_W-1:0] old_left_r;

  logic             new_pending_r;
  logic [PTR_W-1:0] new_ptr_r;

  logic take;
  logic rb_fire;
  logic out_fire;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    ptr_next = (ptr == PTR_W'(ENTRIES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // Take and write buffer read
  // ==========================================================================

  assign take        = i_pend_valid && (used_r != CNT_W'(ENTRIES));
  assign o_take      = take;
  assign o_wbuf_re   = take;
  assign o_wbuf_slot = i_pend_slot;

  // ==========================================================================
  // Read buffer requests, in take order
  // ==========================================================================

  assign o_rb_valid = (rb_left_r != '0);
  assign o_rb_slot  = slot_r[rb_ptr_r];
  assign rb_fire    = o_rb_valid && i_rb_ready;

  // ==========================================================================
  // Merge and output
  // ==========================================================================

  logic                   merged_valid;
  logic [HOST_DATA_W-1:0] merged_data;
  logic                   out_valid_r;
  logic [HSLOT_W-1:0]     out_slot_r;
  logic [HOST_DATA_W-1:0] out_data_r;

  always_comb begin
    for (int b = 0; b < HOST_STRB_W; b++) begin
      merged_data[8*b+:8] = new_strb_r[out_ptr_r][b] ? new_data_r[out_ptr_r][8*b+:8]
                                                      : old_data_r[out_ptr_r][8*b+:8];
    end
  end

  assign merged_valid = (used_r != '0) && has_old_r[out_ptr_r] && has_new_r[out_ptr_r];
  assign out_fire     = merged_valid && (!out_valid_r || i_mrg_ready);

  // The merged line is registered before it leaves, because the entry
  // select and byte mux would otherwise run on into the compressor's first
  // stage in the tracker pool and miss the clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_fire) begin
      out_valid_r <= 1'b1;
    end else if (i_mrg_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_fire) begin
      out_slot_r <= slot_r[out_ptr_r];
      out_data_r <= merged_data;
    end
  end

  assign o_mrg_valid = out_valid_r;
  assign o_mrg_slot  = out_slot_r;
  assign o_mrg_data  = out_data_r;

  // ==========================================================================
  // State
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_ptr_r    <= '0;
      rb_ptr_r      <= '0;
      old_ptr_r     <= '0;
      out_ptr_r     <= '0;
      used_r        <= '0;
      rb_left_r     <= '0;
      old_left_r    <= '0;
      new_pending_r <= 1'b0;
      new_ptr_r     <= '0;
      has_new_r     <= '0;
      has_old_r     <= '0;
    end else begin
      new_pending_r <= take;

      if (take) begin
        take_ptr_r                 <= ptr_next(take_ptr_r);
        new_ptr_r                  <= take_ptr_r;
        has_new_r[take_ptr_r]      <= 1'b0;
        has_old_r[take_ptr_r]      <= 1'b0;
      end

      if (new_pending_r) begin
        has_new_r[new_ptr_r] <= 1'b1;
      end

      if (rb_fire) begin
        rb_ptr_r <= ptr_next(rb_ptr_r);
      end

      if (i_rb_data_valid) begin
        has_old_r[old_ptr_r] <= 1'b1;
        old_ptr_r            <= ptr_next(old_ptr_r);
      end

      if (out_fire) begin
        out_ptr_r <= ptr_next(out_ptr_r);
      end

      used_r     <= used_r + CNT_W'(take) - CNT_W'(out_fire);
      rb_left_r  <= rb_left_r + CNT_W'(take) - CNT_W'(rb_fire);
      old_left_r <= old_left_r + CNT_W'(rb_fire) - CNT_W'(i_rb_data_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      slot_r[take_ptr_r] <= i_pend_slot;
    end
    if (new_pending_r) begin
      new_data_r[new_ptr_r] <= i_wbuf_data;
      new_strb_r[new_ptr_r] <= i_wbuf_strb;
    end
    if (i_rb_data_valid) begin
      old_data_r[old_ptr_r] <= i_rb_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES >= 2 && (ENTRIES & (ENTRIES - 1)) == 0)
    else $error("mcc_bw_merge: ENTRIES must be a power of two");
  end

  a_rb_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rb_valid && !i_rb_ready |=> o_rb_valid && $stable(o_rb_slot));

  a_mrg_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mrg_valid && !i_mrg_ready |=> o_mrg_valid && $stable(o_mrg_slot) && $stable(o_mrg_data));

  a_rb_data_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rb_data_valid |-> (old_left_r != '0) || rb_fire);

  a_used_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_r <= CNT_W'(ENTRIES));
`endif

endmodule
