// ============================================================================
// mcc_bw_inflight.sv : read-modify-writes in flight in the burst writer
// ============================================================================

module mcc_bw_inflight
  import mcc_pkg::*;
#(
    parameter int GROUPS = 129
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_ds_valid,
    input logic                  i_ds_ready,
    input ds_req_t               o_ds_req,
    input logic                  i_rsp_valid,
    input ds_rsp_t               i_rsp,
    input logic     [GROUPS-1:0] busy_r
);

  // A read-modify-write is in flight from its read's issue to its write's B
  bit              enabled;
  bit              rmw     [256];
  int              in_flight;
  int              reads_out;
  int              peak;
  int              peak_reads;
  int              peak_groups;
  longint unsigned peak_at;
  longint unsigned rmw_total;
  longint unsigned now;

  initial begin
    enabled = $test$plusargs("bw_inflight");
    foreach (rmw[i]) rmw[i] = 1'b0;
    in_flight   = 0;
    reads_out   = 0;
    peak        = 0;
    peak_reads  = 0;
    peak_groups = 0;
    peak_at     = 0;
    rmw_total   = 0;
    now         = 0;
  end

  always @(posedge i_clk) begin
    now++;
    if (i_rst_n) begin
      if (o_ds_valid && i_ds_ready && !o_ds_req.write) begin
        rmw[o_ds_req.tag.index] = 1'b1;
        in_flight++;
        reads_out++;
        rmw_total++;
      end
      if (i_rsp_valid && i_rsp.tag.kind == TAG_RMW) begin
        if (!i_rsp.write) begin
          reads_out--;
        end else if (rmw[i_rsp.tag.index]) begin
          rmw[i_rsp.tag.index] = 1'b0;
          in_flight--;
        end
      end
      if (in_flight > peak) begin
        peak    = in_flight;
        peak_at = now;
      end
      if (reads_out > peak_reads) begin
        peak_reads = reads_out;
      end
      if ($countones(busy_r) > peak_groups) begin
        peak_groups = $countones(busy_r);
      end
    end
  end

  final begin
    if (enabled)
      $display("bw_inflight: read-modify-writes %0d, peak in flight %0d at cycle %0d, peak reads outstanding %0d, peak groups held %0d",
               rmw_total, peak, peak_at, peak_reads, peak_groups);
  end

endmodule

bind mcc_burst_writer mcc_bw_inflight #(
    .GROUPS(TRACKERS + 1)
) u_bw_inflight (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_ds_valid(o_ds_valid),
    .i_ds_ready(i_ds_ready),
    .o_ds_req  (o_ds_req),
    .i_rsp_valid(i_rsp_valid),
    .i_rsp     (i_rsp),
    .busy_r    (busy_r)
);
