// ============================================================================
// mcc_cs_rsp_queue.sv : one channel's response queue with bypass
// ============================================================================

module mcc_cs_rsp_queue
  import mcc_pkg::*;
#(
  parameter  int RSP_LATENCY = 5,
  parameter  int DEPTH       = RSP_LATENCY + 2,
  localparam int CNT_W       = $clog2(DEPTH + 1)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // Decoded responses of the channel's arbiter
  input  logic                 i_valid,
  input  ds_rsp_t              i_rsp,
  input  logic [DS_DATA_W-1:0] i_data,
  output logic                 o_room,

  // Head towards the merge
  output logic                 o_head_valid,
  output ds_rsp_t              o_head_rsp,
  output logic [DS_DATA_W-1:0] o_head_data,
  output logic                 o_head_bypass,
  input  logic                 i_head_take,

  output logic [CNT_W-1:0]     o_count
);

  // Room is kept while one response can still arrive in the cycle the room
  // flop is high and RSP_LATENCY more after it falls
  localparam int ROOM_HIGH = DEPTH - RSP_LATENCY - 1;
  localparam int PTR_W     = $clog2(DEPTH);

  typedef struct packed {
    ds_rsp_t                rsp;
    logic [DS_DATA_W-1:0]   data;
  } entry_t;

  entry_t               in_entry;
  entry_t               queue_entry;
  entry_t               entry_r [DEPTH];
  logic [PTR_W-1:0]     rd_ptr_r;
  logic [PTR_W-1:0]     wr_ptr_r;
  logic [CNT_W-1:0]     count_r;
  logic                 queue_empty;
  logic                 queue_full;
  logic                 push;
  logic                 pop;
  logic [CNT_W-1:0]     count_nxt;
  logic                 room_r;
  logic                 room_nxt;

  assign in_entry.rsp  = i_rsp;
  assign in_entry.data = i_data;

  // ==========================================================================
  // Queue
  // ==========================================================================

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      ptr_inc = '0;
    end else begin
      ptr_inc = ptr + 1'b1;
    end
  endfunction

  assign queue_empty = (count_r == '0);
  assign queue_full  = (count_r == CNT_W'(DEPTH));

  // Read by constant index, so that no pointer code above DEPTH - 1 reads
  // past the array
  always_comb begin
    queue_entry = entry_r[0];
    for (int e = 1; e < DEPTH; e++) begin
      if (rd_ptr_r == PTR_W'(e)) begin
        queue_entry = entry_r[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r <= count_nxt;
    end
  end

  // The entry at the write pointer is written by every arriving response,
  // so the merge's grant reaches only the pointers and not the data enables
  always_ff @(posedge i_clk) begin
    if (i_valid && !queue_full) begin
      entry_r[wr_ptr_r] <= in_entry;
    end
  end

  // ==========================================================================
  // Head and bypass
  // ==========================================================================

  // A response that finds the queue empty is the head in its own cycle and
  // is queued only when the merge does not take it
  assign o_head_bypass = queue_empty;
  assign o_head_valid  = !queue_empty || i_valid;
  assign o_head_rsp    = queue_empty ? i_rsp : queue_entry.rsp;
  assign o_head_data   = queue_empty ? i_data : queue_entry.data;

  assign pop  = i_head_take && !queue_empty;
  assign push = i_valid && !(i_head_take && queue_empty);

  assign o_count = count_r;

  // ==========================================================================
  // Room
  // ==========================================================================

  assign count_nxt = count_r + CNT_W'(push) - CNT_W'(pop);
  assign room_nxt  = (count_nxt <= CNT_W'(ROOM_HIGH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_r <= 1'b0;
    end else begin
      room_r <= room_nxt;
    end
  end

  assign o_room = room_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (RSP_LATENCY >= 1 && DEPTH >= RSP_LATENCY + 2)
    else $error("mcc_cs_rsp_queue: DEPTH must cover RSP_LATENCY and one more");
  end

  // Room keeps the free entries above what can still arrive, so a full
  // queue sees no response, even in a cycle in which its head leaves
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !queue_full);

  a_take_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_take |-> o_head_valid);

  a_ptr_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(rd_ptr_r) < DEPTH && int'(wr_ptr_r) < DEPTH);

  a_pop_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> !queue_empty);

  a_reset_room : assert property (@(posedge i_clk)
    !i_rst_n |=> !o_room);

  // Arbiter side of the room rule: it takes nothing while room is low, so
  // no more than RSP_LATENCY responses arrive in one stretch of low room
  logic [CNT_W-1:0] low_arrivals_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || room_r) begin
      low_arrivals_r <= '0;
    end else if (i_valid && low_arrivals_r != '1) begin
      low_arrivals_r <= low_arrivals_r + 1'b1;
    end
  end

  a_arbiter_latency : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!room_r && i_valid) |-> low_arrivals_r < CNT_W'(RSP_LATENCY));
`endif

endmodule
