// ============================================================================
// mcc_ma_idpool.sv : free list of downstream transaction IDs
// ============================================================================

module mcc_ma_idpool
  import mcc_pkg::*;
#(
  parameter  int IDS   = 1 << DS_ID_W,
  localparam int PTR_W = (IDS > 1) ? $clog2(IDS) : 1,
  localparam int CNT_W = $clog2(IDS + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  output logic               o_avail,
  output logic [DS_ID_W-1:0] o_id,
  input  logic               i_alloc,

  input  logic               i_release,
  input  logic [DS_ID_W-1:0] i_release_id,

  output logic [IDS-1:0]     o_busy
);

  // The ID on offer sits in a register in front of a FIFO of free IDs. Reset
  // puts ID 0 on offer and the others in the FIFO, a release pushes its ID
  // and an issue loads the next ID from the FIFO head.
  logic [DS_ID_W-1:0] free_r [IDS];
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [PTR_W-1:0]   rd_ptr_nxt;
  logic [PTR_W-1:0]   wr_ptr_r;
  logic [PTR_W-1:0]   wr_ptr_nxt;
  logic [CNT_W-1:0]   count_r;
  logic [CNT_W-1:0]   count_nxt;
  logic               offer_valid_r;
  logic               offer_valid_nxt;
  logic [DS_ID_W-1:0] offer_id_r;
  logic [DS_ID_W-1:0] offer_id_nxt;
  logic [IDS-1:0]     busy_r;
  logic [IDS-1:0]     busy_nxt;
  logic               refill;
  logic               load;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    ptr_inc = (32'(ptr) == IDS - 1) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign o_avail = offer_valid_r;
  assign o_id    = offer_id_r;
  assign o_busy  = busy_r;

  // ==========================================================================
  // Offer and free list
  // ==========================================================================

  assign refill = i_alloc || !offer_valid_r;
  assign load   = refill && (count_r != '0);

  always_comb begin
    offer_valid_nxt = offer_valid_r;
    offer_id_nxt    = offer_id_r;
    rd_ptr_nxt      = rd_ptr_r;
    wr_ptr_nxt      = wr_ptr_r;
    if (refill) begin
      offer_valid_nxt = load;
      offer_id_nxt    = free_r[rd_ptr_r];
    end
    if (load) begin
      rd_ptr_nxt = ptr_inc(rd_ptr_r);
    end
    if (i_release) begin
      wr_ptr_nxt = ptr_inc(wr_ptr_r);
    end
    count_nxt = count_r + CNT_W'(i_release) - CNT_W'(load);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b1;
      offer_id_r    <= '0;
      rd_ptr_r      <= ptr_inc('0);
      wr_ptr_r      <= '0;
      count_r       <= CNT_W'(IDS - 1);
    end else begin
      offer_valid_r <= offer_valid_nxt;
      offer_id_r    <= offer_id_nxt;
      rd_ptr_r      <= rd_ptr_nxt;
      wr_ptr_r      <= wr_ptr_nxt;
      count_r       <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < IDS; i++) begin
      if (!i_rst_n) begin
        free_r[i] <= DS_ID_W'(i);
      end else if (i_release && 32'(wr_ptr_r) == i) begin
        free_r[i] <= i_release_id;
      end
    end
  end

  // ==========================================================================
  // Busy map
  // ==========================================================================

  always_comb begin
    busy_nxt = busy_r;
    if (i_release) begin
      busy_nxt[i_release_id] = 1'b0;
    end
    if (i_alloc) begin
      busy_nxt[offer_id_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_avail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_avail);

  // No ID is issued twice
  a_alloc_free_id : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> !busy_r[o_id]);

  // No ID is released that is not busy
  a_release_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> busy_r[i_release_id]);

  a_offer_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_valid_r |-> !busy_r[offer_id_r]);

  a_list_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) <= IDS);

  a_list_head_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 |-> !busy_r[free_r[rd_ptr_r]]);

  // Every ID is on offer, in the free list or busy, and only once
  a_ids_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(offer_valid_r) + $countones(busy_r) == IDS);
`endif

endmodule
