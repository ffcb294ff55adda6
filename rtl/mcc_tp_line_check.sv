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
    input logic [TRACKERS-1:0]                  i_closing,   // completed, response not yet sent
    input logic [TRACKERS-1:0][LINE_ADDR_W-1:0] i_line_addr,

    // New slot
    input logic                   i_alloc,
    input logic [    HSLOT_W-1:0] i_alloc_slot,
    input logic                   i_alloc_write,
    input logic [LINE_ADDR_W-1:0] i_alloc_line,

    input logic [TRACKERS-1:0] i_leave,  // leaves the check, a kept write later

    // Read that took its line from a buffered write stops waiting
    input logic               i_clear,
    input logic [HSLOT_W-1:0] i_clear_slot,
    input logic [HSLOT_W-1:0] i_clear_src,   // the write it took from

    output logic                              o_conflict,  // the new slot must wait
    output logic [TRACKERS-1:0]               o_blocked,
    output logic [TRACKERS-1:0][TRACKERS-1:0] o_wait,
    output logic [TRACKERS-1:0]               o_take_ok,   // waits for buffered writes only
    output logic [TRACKERS-1:0][ HSLOT_W-1:0] o_take_src,  // newest older write of the line
    output logic [TRACKERS-1:0]               o_keep       // completed write kept for its reads
);

  logic [TRACKERS-1:0] line_eq;
  logic [TRACKERS-1:0] match;
  logic [TRACKERS-1:0] close_match;
  logic [TRACKERS-1:0] arrive_match;
  logic [TRACKERS-1:0] tail_r;
  logic [TRACKERS-1:0] tail_nxt;
  logic [TRACKERS-1:0] src_vec;
  logic [ HSLOT_W-1:0] src_idx;
  logic [TRACKERS-1:0][HSLOT_W-1:0] src_r;

  // Reads that took each write as their source and have not taken its line
  localparam int RCNT_W = HSLOT_W + 1;

  logic [TRACKERS-1:0][RCNT_W-1:0] rcnt_r;
  logic [TRACKERS-1:0]             rcnt_inc;
  logic [TRACKERS-1:0]             rcnt_dec;
  logic [TRACKERS-1:0]             rd_left;
  logic [TRACKERS-1:0]             keep_r;
  logic [TRACKERS-1:0]             keep_set;
  logic [TRACKERS-1:0]             chain_leave;
  logic                            src_read;

  // A slot leaving in the allocation cycle no longer counts, except for a
  // read of a buffered write's line. A read also waits for the newest write
  // of its line that has completed and not yet sent its response, and takes
  // that write's line.
  for (genvar s = 0; s < TRACKERS; s++) begin : g_match
    assign line_eq[s] = (i_line_addr[s] == i_alloc_line);
    assign match[s]       = i_in_check[s] && line_eq[s] && (i_write[s] || i_alloc_write)
                         && (!i_leave[s] || (i_buffered[s] && !i_alloc_write));
    assign close_match[s] = i_closing[s] && tail_r[s] && line_eq[s] && !i_alloc_write;
  end

  assign arrive_match = match | close_match;
  assign o_conflict   = (arrive_match != '0);

  // A read that took its line has its row cleared beside any allocation
  mcc_hazard_chain #(
      .ENTRIES(TRACKERS)
  ) u_chain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_arrive      (i_alloc),
      .i_arrive_idx  (i_alloc_slot),
      .i_arrive_match(arrive_match),
      .i_leave       (chain_leave),
      .i_clear       (i_clear),
      .i_clear_idx   (i_clear_slot),
      .o_blocked     (o_blocked),
      .o_wait        (o_wait)
  );

  // --------------------------------------------------------------------------
  // Newest write of each line
  // --------------------------------------------------------------------------

  // Writes of one line leave the check in allocation order, so the newest
  // write in check or closing is the last one allocated. A read records it
  // as the source of a take.
  always_comb begin
    tail_nxt = tail_r;
    if (i_alloc && i_alloc_write) begin
      tail_nxt = tail_r & ~line_eq;
      tail_nxt[i_alloc_slot] = 1'b1;
    end
  end

  assign src_vec = arrive_match & tail_r & i_write;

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

  // --------------------------------------------------------------------------
  // Completed writes kept for their reads
  // --------------------------------------------------------------------------

  // A buffered write that completes while reads of its line wait to take its
  // line stays in their wait rows until the last of them has taken it, so
  // that they are not sent to the pipeline. Until its response is sent it
  // is matched by new reads of its line only, and kept for them.
  assign src_read = i_alloc && !i_alloc_write && (arrive_match != '0);

  for (genvar s = 0; s < TRACKERS; s++) begin : g_keep
    assign rcnt_inc[s] = src_read && src_vec[s];
    assign rcnt_dec[s] = i_clear && i_clear_src == HSLOT_W'(s);
    // Reads still to take. A take counts from the next cycle, which keeps
    // the take's select out of the chain's leave.
    assign rd_left[s] = (rcnt_r[s] != '0) || rcnt_inc[s];
    assign keep_set[s]    = (i_leave[s] && i_buffered[s] && rd_left[s])
                         || (rcnt_inc[s] && !i_in_check[s]);
    assign chain_leave[s] = (i_leave[s] && !keep_set[s]) || (keep_r[s] && !rd_left[s]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rcnt_r[s] <= '0;
        keep_r[s] <= 1'b0;
      end else begin
        if (chain_leave[s] || (i_alloc && i_alloc_slot == HSLOT_W'(s))) begin
          rcnt_r[s] <= '0;
        end else if (rcnt_inc[s] != rcnt_dec[s]) begin
          rcnt_r[s] <= rcnt_inc[s] ? rcnt_r[s] + 1'b1 : rcnt_r[s] - 1'b1;
        end
        keep_r[s] <= keep_set[s] || (keep_r[s] && rd_left[s]);
      end
    end
  end

  assign o_keep = keep_r;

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
    i_alloc && !i_alloc_write && arrive_match != '0 |-> $onehot(src_vec));
  a_close_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_closing & i_in_check) == '0);
  a_alloc_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !i_in_check[i_alloc_slot]);
  // A kept write has left the check, and its reads can take its line
  for (genvar s = 0; s < TRACKERS; s++) begin : g_keep_chk
    a_keep_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_r[s] |-> !i_in_check[s] && i_write[s]);
    a_keep_no_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_r[s] |-> !(i_alloc && i_alloc_slot == HSLOT_W'(s)));
    a_rcnt_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rcnt_r[s] <= RCNT_W'(TRACKERS) && !(rcnt_dec[s] && rcnt_r[s] == '0));
  end
  c_keep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) keep_set != '0);
`endif

endmodule
