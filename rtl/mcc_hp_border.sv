// ============================================================================
// mcc_hp_border.sv : write response table and same-ID B order
// ============================================================================

module mcc_hp_border
  import mcc_pkg::*;
#(
    parameter int WTAGS   = 64,
    localparam int WTAG_W = $clog2(WTAGS),
    localparam int IDS    = 1 << HOST_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // AW accepted
    output logic                 o_free_any,
    output logic [   WTAG_W-1:0] o_free_tag,
    input  logic                 i_aw,
    input  logic [HOST_ID_W-1:0] i_aw_id,

    // Line of an AW handed to the tracker pool
    input logic              i_issue,
    input logic [WTAG_W-1:0] i_issue_tag,
    input logic              i_issue_last,

    // Line of an AW done
    input logic              i_done,
    input logic [WTAG_W-1:0] i_done_tag,
    input logic [       1:0] i_done_resp,

    // Host B channel
    output logic                 o_bvalid,
    input  logic                 i_bready,
    output logic [HOST_ID_W-1:0] o_bid,
    output logic [          1:0] o_bresp
);

  logic [    WTAGS-1:0]                valid_r;
  logic [    WTAGS-1:0]                head_r;
  logic [    WTAGS-1:0]                issued_r;  // last line handed over
  logic [    WTAGS-1:0]                has_next_r;
  logic [    WTAGS-1:0][   WTAG_W-1:0] next_r;
  logic [    WTAGS-1:0][HOST_ID_W-1:0] id_r;
  logic [    WTAGS-1:0][          8:0] open_r;  // lines handed over, not yet done
  logic [    WTAGS-1:0][          1:0] resp_r;

  logic [      IDS-1:0]                id_busy_r;
  logic [      IDS-1:0][   WTAG_W-1:0] id_tail_r;

  logic [    WTAGS-1:0]                complete;
  logic                                b_any;
  logic [   WTAG_W-1:0]                b_tag;
  logic                                b_load;
  logic [HOST_ID_W-1:0]                b_id;
  logic                                b_was_tail;
  logic                                aw_empty;
  logic [   WTAG_W-1:0]                aw_tail;

  // --------------------------------------------------------------------------
  // Free entry and completion
  // --------------------------------------------------------------------------

  always_comb begin
    o_free_any = 1'b0;
    o_free_tag = '0;
    b_any      = 1'b0;
    b_tag      = '0;
    for (int t = WTAGS - 1; t >= 0; t--) begin
      if (!valid_r[t]) begin
        o_free_any = 1'b1;
        o_free_tag = WTAG_W'(t);
      end
      if (complete[t]) begin
        b_any = 1'b1;
        b_tag = WTAG_W'(t);
      end
    end
  end

  for (genvar t = 0; t < WTAGS; t++) begin : g_complete
    assign complete[t] = valid_r[t] && head_r[t] && issued_r[t] && (open_r[t] == '0);
  end

  assign b_load     = b_any && (!o_bvalid || i_bready);
  assign b_id       = id_r[b_tag];
  assign b_was_tail = !has_next_r[b_tag];
  assign aw_tail    = id_tail_r[i_aw_id];
  assign aw_empty   = !id_busy_r[i_aw_id] || (b_load && b_id == i_aw_id && b_was_tail);

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  for (genvar t = 0; t < WTAGS; t++) begin : g_entry
    logic new_entry;
    logic issue_here;
    logic done_here;

    assign new_entry  = i_aw && (o_free_tag == WTAG_W'(t));
    assign issue_here = i_issue && (i_issue_tag == WTAG_W'(t));
    assign done_here  = i_done && (i_done_tag == WTAG_W'(t));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[t]    <= 1'b0;
        head_r[t]     <= 1'b0;
        issued_r[t]   <= 1'b0;
        has_next_r[t] <= 1'b0;
        open_r[t]     <= '0;
        resp_r[t]     <= RESP_OKAY;
      end else if (new_entry) begin
        valid_r[t]    <= 1'b1;
        head_r[t]     <= aw_empty;
        issued_r[t]   <= 1'b0;
        has_next_r[t] <= 1'b0;
        open_r[t]     <= '0;
        resp_r[t]     <= RESP_OKAY;
      end else if (b_load && b_tag == WTAG_W'(t)) begin
        valid_r[t] <= 1'b0;
        head_r[t]  <= 1'b0;
      end else begin
        if (b_load && has_next_r[b_tag] && next_r[b_tag] == WTAG_W'(t)) begin
          head_r[t] <= 1'b1;
        end
        if (i_aw && !aw_empty && aw_tail == WTAG_W'(t)) begin
          has_next_r[t] <= 1'b1;
        end
        if (issue_here && i_issue_last) begin
          issued_r[t] <= 1'b1;
        end
        open_r[t] <= open_r[t] + 9'(issue_here) - 9'(done_here);
        if (done_here && i_done_resp > resp_r[t]) begin
          resp_r[t] <= i_done_resp;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (new_entry) begin
        id_r[t] <= i_aw_id;
      end
      if (i_aw && !aw_empty && aw_tail == WTAG_W'(t)) begin
        next_r[t] <= o_free_tag;
      end
    end
  end

  for (genvar i = 0; i < IDS; i++) begin : g_id
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        id_busy_r[i] <= 1'b0;
      end else if (i_aw && i_aw_id == HOST_ID_W'(i)) begin
        id_busy_r[i] <= 1'b1;
      end else if (b_load && b_id == HOST_ID_W'(i) && b_was_tail) begin
        id_busy_r[i] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_aw && i_aw_id == HOST_ID_W'(i)) begin
        id_tail_r[i] <= o_free_tag;
      end
    end
  end

  // --------------------------------------------------------------------------
  // B output
  // --------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
    end else if (!o_bvalid || i_bready) begin
      o_bvalid <= b_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      o_bid   <= b_id;
      o_bresp <= resp_r[b_tag];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));
  a_aw_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw |-> o_free_any);
  a_issue_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> valid_r[i_issue_tag] && !issued_r[i_issue_tag]);
  a_done_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done |-> valid_r[i_done_tag] && (open_r[i_done_tag] != '0));
  a_done_same_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done && i_issue && i_done_tag == i_issue_tag |-> open_r[i_done_tag] != '0);
`endif

endmodule
