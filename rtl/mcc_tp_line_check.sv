// ============================================================================
// mcc_tp_line_check.sv : host line hazard check at allocation
// ============================================================================

module mcc_tp_line_check
  import mcc_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slots holding their line
    input logic [TRACKERS-1:0]                  i_in_check,
    input logic [TRACKERS-1:0]                  i_write,
    input logic [TRACKERS-1:0]                  i_parked,
    input logic [TRACKERS-1:0]                  i_buffered,  // write with its compressed line buffered
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] i_line_addr,

    // New slot
    input logic                   i_alloc,
    input logic [    HSLOT_W-1:0] i_alloc_slot,
    input logic                   i_alloc_write,
    input logic [LINE_ADDR_W-1:0] i_alloc_line,

    input logic [TRACKERS-1:0] i_leave,

    // Read that took its line from a buffered write stops waiting
    input logic               i_clear,
    input logic [HSLOT_W-1:0] i_clear_slot,
    input logic [HSLOT_W-1:0] i_clear_src,   // the write it took from

    output logic                              o_conflict,  // the new slot must wait
    output logic [TRACKERS-1:0]               o_blocked,
    output logic [TRACKERS-1:0][TRACKERS-1:0] o_wait,
    output logic [TRACKERS-1:0]               o_take_ok,  // waits for buffered writes only
    output logic [TRACKERS-1:0][HSLOT_W-1:0]  o_take_src  // newest older write of the line
);

  logic [TRACKERS-1:0] match;
  logic [TRACKERS-1:0] tail_r;
  logic [TRACKERS-1:0] tail_nxt;
  logic [TRACKERS-1:0] src_vec;
  logic [ HSLOT_W-1:0] src_idx;
  logic [TRACKERS-1:0][HSLOT_W-1:0] src_r;

  // A slot leaving in the allocation cycle no longer counts
  for (genvar s = 0; s < TRACKERS; s++) begin : g_match
    assign match[s] = i_in_check[s] && !i_leave[s] && (i_line_addr[s] == i_alloc_line)
                   && (i_write[s] || i_alloc_write);
  end

  assign o_conflict = (match != '0);

  // A read that took its line has its row cleared beside any allocation
  mcc_hazard_chain #(
      .ENTRIES(TRACKERS)
  ) u_chain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arrive      (i_alloc),
      .i_arrive_idx  (i_alloc_slot),
      .i_arrive_match(match),
      .i_leave       (i_leave),
      .i_clear       (i_clear),
      .i_clear_idx   (i_clear_slot),
      .o_blocked     (o_blocked),
      .o_wait        (o_wait)
  );

  // --------------------------------------------------------------------------
  // Newest write of each line
  // --------------------------------------------------------------------------

  // Writes of one line leave the check in allocation order, so the newest
  // write in check is the last one allocated. A read records it as the source
  // of a take.
  always_comb begin
    tail_nxt = tail_r;
    if (i_alloc && i_alloc_write) begin
      tail_nxt = tail_r & ~match;
      tail_nxt[i_alloc_slot] = 1'b1;
    end
  end

  assign src_vec = match & tail_r & i_write;

  // One-hot to index
  always_comb begin
    src_idx = '0;
    for (int s = 0; s < TRACKERS; s++) begin
      if (src_vec[s]) begin
        src_idx = src_idx | HSLOT_W'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else begin
      tail_r <= tail_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc && !i_alloc_write) begin
      src_r[i_alloc_slot] <= src_idx;
    end
  end

  // A read waits for writes only. It may take its line once every write it
  // waits for has its compressed line buffered.
  for (genvar s = 0; s < TRACKERS; s++) begin : g_take_ok
    assign o_take_ok[s]  = o_blocked[s] && ((o_wait[s] & ~i_buffered) == '0);
    assign o_take_src[s] = src_r[s];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [TRACKERS-1:0]               writer_overlap;
  logic [TRACKERS-1:0]               took_r;
  logic [TRACKERS-1:0][TRACKERS-1:0] took_row_r;

  // Reads that took their line from a buffered write, and the writes they
  // waited for then
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      took_r <= '0;
    end else begin
      took_r <= took_r & ~i_leave;
      if (i_clear) begin
        took_r[i_clear_slot] <= 1'b1;
      end
    end
    if (i_clear) begin
      took_row_r[i_clear_slot] <= o_wait[i_clear_slot];
    end
  end

  // Two slots of one line never both proceed while either writes. A read
  // that took its line proceeds beside the older writes it waited for only.
  for (genvar s = 0; s < TRACKERS; s++) begin : g_excl
    always_comb begin
      writer_overlap[s] = 1'b0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (t != s && i_in_check[s] && i_in_check[t] && !o_blocked[s] && !o_blocked[t]
            && i_line_addr[s] == i_line_addr[t] && (i_write[s] || i_write[t])
            && !(took_r[s] && took_row_r[s][t])
            && !(took_r[t] && took_row_r[t][s])) begin
          writer_overlap[s] = 1'b1;
        end
      end
    end
  end

  a_line_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writer_overlap == '0);
  // A second write to a line waits behind the first, so it cannot park
  for (genvar s = 0; s < TRACKERS; s++) begin : g_parked_row
    a_one_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wait[s] & i_parked));
  end
  a_clear_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> i_in_check[i_clear_slot] && !i_write[i_clear_slot]
             && o_take_ok[i_clear_slot] && i_clear_src == src_r[i_clear_slot]
             && o_wait[i_clear_slot][i_clear_src]);
  // The source of a take is the newest write the read waits for
  for (genvar s = 0; s < TRACKERS; s++) begin : g_src_newest
    a_src_newest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_blocked[s] && !i_write[s] |->
        o_wait[s][src_r[s]] && ((o_wait[s] & o_wait[src_r[s]]) == (o_wait[s] & ~(TRACKERS'(1) << src_r[s]))));
  end
  a_tail_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc && !i_alloc_write && match != '0 |-> $onehot(src_vec));
  a_alloc_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !i_in_check[i_alloc_slot]);
`endif

endmodule
