// ============================================================================
// mcc_channel_switch.sv : requests to channel arbiters, responses merged
// ============================================================================

module mcc_channel_switch
  import mcc_pkg::*;
#(
  parameter  int CHANNELS    = 2,
  parameter  int REQUESTERS  = 5,
  parameter  int RSP_LATENCY = 5,
  localparam int CHANNEL_W   = 1
) (
  input  logic                                              i_clk,
  input  logic                                              i_rst_n,

  // Requesters
  input  logic [REQUESTERS-1:0]                             i_req_valid,
  output logic [REQUESTERS-1:0]                             o_req_ready,
  input  ds_req_t [REQUESTERS-1:0]                          i_req,
  input  logic [REQUESTERS-1:0][DS_DATA_W-1:0]              i_req_wdata,
  input  logic [REQUESTERS-1:0][CHANNEL_W-1:0]              i_req_channel,
  output logic [REQUESTERS-1:0][CHANNELS-1:0]               o_ch_ready,

  // Channel arbiters' requester ports
  output logic [CHANNELS-1:0][REQUESTERS-1:0]               o_arb_req_valid,
  input  logic [CHANNELS-1:0][REQUESTERS-1:0]               i_arb_req_ready,
  output ds_req_t [CHANNELS-1:0][REQUESTERS-1:0]            o_arb_req,
  output logic [CHANNELS-1:0][REQUESTERS-1:0][DS_DATA_W-1:0] o_arb_req_wdata,

  // Channel arbiters' decoded responses
  input  logic [CHANNELS-1:0]                               i_arb_rsp_valid,
  input  ds_rsp_t [CHANNELS-1:0]                            i_arb_rsp,
  input  logic [CHANNELS-1:0][DS_DATA_W-1:0]                i_arb_rsp_data,
  output logic [CHANNELS-1:0]                               o_rsp_room,

  // Merged responses, never back-pressured
  output logic                                              o_rsp_valid,
  output ds_rsp_t                                           o_rsp,
  output logic [DS_DATA_W-1:0]                              o_rsp_data,
  output logic [CHANNEL_W-1:0]                              o_rsp_channel
);

  // The queue covers the responses an arbiter holds when it stops taking,
  // the one taken in the cycle the room flop is still high, and one more so
  // that room stays up while a single response waits
  localparam int QUEUE_DEPTH = RSP_LATENCY + 2;
  localparam int QCNT_W      = $clog2(QUEUE_DEPTH + 1);

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Request and data go to every arbiter; only the valid is steered. The
  // arbiters register their inputs, so the switch adds no register here.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_steer
    for (genvar r = 0; r < REQUESTERS; r++) begin : g_req
      assign o_arb_req_valid[c][r] = i_req_valid[r] && (i_req_channel[r] == CHANNEL_W'(c));
      assign o_arb_req[c][r]       = i_req[r];
      assign o_arb_req_wdata[c][r] = i_req_wdata[r];
      assign o_ch_ready[r][c]      = i_arb_req_ready[c][r];
    end
  end

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_ready
    if (CHANNELS == 1) begin : g_one
      assign o_req_ready[r] = i_arb_req_ready[0][r];
    end else begin : g_two
      assign o_req_ready[r] = i_arb_req_ready[i_req_channel[r]][r];
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic [CHANNELS-1:0]                 head_valid;
  ds_rsp_t [CHANNELS-1:0]              head_rsp;
  logic [CHANNELS-1:0][DS_DATA_W-1:0]  head_data;
  logic [CHANNELS-1:0]                 head_bypass;
  logic [CHANNELS-1:0]                 grant;
  logic [CHANNELS-1:0][QCNT_W-1:0]     queue_count;

  if (CHANNELS == 1) begin : g_wires
    assign head_valid     = i_arb_rsp_valid;
    assign head_rsp       = i_arb_rsp;
    assign head_data      = i_arb_rsp_data;
    assign head_bypass    = 1'b1;
    assign grant          = i_arb_rsp_valid;
    assign queue_count    = '0;
    assign o_rsp_room     = 1'b1;
    assign o_rsp_valid    = head_valid[0];
    assign o_rsp          = head_rsp[0];
    assign o_rsp_data     = head_data[0];
    assign o_rsp_channel  = '0;
  end else if (CHANNELS == 2) begin : g_merge
    for (genvar c = 0; c < CHANNELS; c++) begin : g_queue
      mcc_cs_rsp_queue #(
        .RSP_LATENCY (RSP_LATENCY),
        .DEPTH       (QUEUE_DEPTH)
      ) u_queue (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (i_arb_rsp_valid[c]),
        .i_rsp         (i_arb_rsp[c]),
        .i_data        (i_arb_rsp_data[c]),
        .o_room        (o_rsp_room[c]),
        .o_head_valid  (head_valid[c]),
        .o_head_rsp    (head_rsp[c]),
        .o_head_data   (head_data[c]),
        .o_head_bypass (head_bypass[c]),
        .i_head_take   (grant[c]),
        .o_count       (queue_count[c])
      );
    end

    // Round robin: when both heads wait, the channel not granted last goes
    logic last_r;

    assign grant[0] = head_valid[0] && (!head_valid[1] || last_r);
    assign grant[1] = head_valid[1] && (!head_valid[0] || !last_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r <= 1'b0;
      end else if (grant != '0) begin
        last_r <= grant[1];
      end
    end

    // The data select leaves out the case of no head, which keeps the
    // arbiters' valids one gate from the select of 577 bits
    logic select_one;

    assign select_one = !head_valid[0] || (head_valid[1] && !last_r);

    assign o_rsp_valid   = grant != '0;
    assign o_rsp         = select_one ? head_rsp[1] : head_rsp[0];
    assign o_rsp_data    = select_one ? head_data[1] : head_data[0];
    assign o_rsp_channel = select_one;
  end else begin : g_unsupported
    initial begin
      $error("mcc_channel_switch: CHANNELS must be 1 or 2");
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Requests: each reaches its own channel's arbiter and no other, and stays
  // offered, with its channel, until taken
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req_checks
    a_channel_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid[r] |-> int'(i_req_channel[r]) < CHANNELS);

    a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid[r] && !o_req_ready[r])
      |=> i_req_valid[r] && $stable(i_req[r]) && $stable(i_req_channel[r]));

    for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
      a_steer_own : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_arb_req_valid[c][r] |-> i_req_valid[r] && i_req_channel[r] == CHANNEL_W'(c));

      a_steer_taken : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_req_valid[r] && i_req_channel[r] == CHANNEL_W'(c))
        |-> o_arb_req_valid[c][r] && (o_req_ready[r] == i_arb_req_ready[c][r]));
    end
  end

  // Responses: one per cycle, whenever a head waits
  a_work_conserving : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_valid != '0) |-> o_rsp_valid);

  a_one_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(grant) && ((grant & ~head_valid) == '0));

  a_channel_granted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> grant[o_rsp_channel]);

  // Per channel, responses in equal responses out plus those queued
  logic [CHANNELS-1:0][31:0] rsp_in_r;
  logic [CHANNELS-1:0][31:0] rsp_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_in_r  <= '0;
      rsp_out_r <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        rsp_in_r[c]  <= rsp_in_r[c] + 32'(i_arb_rsp_valid[c]);
        rsp_out_r[c] <= rsp_out_r[c] + 32'(grant[c]);
      end
    end
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_rsp_checks
    a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arb_rsp_valid[c] |-> queue_count[c] < QCNT_W'(QUEUE_DEPTH));

    a_none_lost : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_in_r[c] - rsp_out_r[c] == 32'(queue_count[c]));

    // A head that loses the merge goes in the next cycle
    a_fair : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (head_valid[c] && !grant[c]) |=> grant[c]);

    // A response that finds its queue empty and wins leaves in its own cycle
    a_bypass : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_arb_rsp_valid[c] && head_bypass[c] && grant[c])
      |-> o_rsp == i_arb_rsp[c] && o_rsp_data == i_arb_rsp_data[c]);
  end
`endif

endmodule
