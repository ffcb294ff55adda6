// ============================================================================
// mcc_desc_prefetch.sv : stream detector for descriptor prefetch
// ============================================================================

module mcc_desc_prefetch
  import mcc_pkg::*;
#(
  parameter int STREAMS = 16
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                    i_cfg,          // no field is used
  /* verilator lint_on UNUSEDSIGNAL */

  // Demand segments seen by the descriptor pipeline
  input  logic                    i_demand_valid,
  input  logic [SEG_W-1:0]        i_demand_seg,

  // Demand miss that merged into a prefetch still in flight, in the same
  // cycle as its demand segment
  input  logic                    i_late,

  // Prefetch probes
  output logic                    o_pf_valid,
  input  logic                    i_pf_ready,
  output logic [SEG_W-1:0]        o_pf_seg
);

  localparam int STREAM_W     = $clog2(STREAMS);
  localparam int STRIDE_W     = 8;    // signed, segments
  localparam int WINDOW       = 64;   // largest stride learned
  localparam int DIST_W       = 4;
  localparam int DIST_START   = 2;
  localparam int DIST_MAX     = 8;
  localparam int CONFIRMED    = 2;

  typedef logic signed [STRIDE_W-1:0] stride_t;

  typedef struct packed {
    logic                valid;
    logic [SEG_W-1:0]    last;
    stride_t             stride;
    logic [1:0]          confidence;
    logic [DIST_W-1:0]   distance;
    logic [DIST_W-1:0]   ahead;      // probes issued beyond last
    logic [SEG_W-1:0]    next;       // next probe: last + stride x (ahead + 1)
  } stream_t;

  stream_t [STREAMS-1:0] stream_r;

  function automatic logic [SEG_W-1:0] widen(input stride_t stride);
    widen = {{(SEG_W - STRIDE_W){stride[STRIDE_W-1]}}, stride};
  endfunction

  // ==========================================================================
  // Demand match, registered once
  // ==========================================================================

  // Stage 1 compares the demand segment with every stream; stage 2 updates
  // the chosen stream, so the compare and the update never share a cycle
  logic                  d_valid_r;
  logic                  d_late_r;
  logic [SEG_W-1:0]      d_seg_r;
  logic [STREAMS-1:0]    d_same_r;
  logic [STREAMS-1:0]    d_step_r;
  logic [STREAMS-1:0]    d_near_r;

  logic [STREAMS-1:0]    same;
  logic [STREAMS-1:0]    step;
  logic [STREAMS-1:0]    near;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      logic [SEG_W-1:0] delta;
      delta   = i_demand_seg - stream_r[s].last;
      same[s] = stream_r[s].valid && (delta == '0);
      step[s] = stream_r[s].valid && (delta == widen(stream_r[s].stride)) && (stream_r[s].stride != '0);
      near[s] = stream_r[s].valid && (delta != '0)
             && ((delta < SEG_W'(WINDOW)) || (delta > SEG_W'(-WINDOW)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_late_r  <= 1'b0;
    end else begin
      // Repeats of the segment just seen are dropped: the lines of one
      // segment arrive back to back and the stream is not updated yet
      d_valid_r <= i_demand_valid && !(d_valid_r && i_demand_seg == d_seg_r);
      d_late_r  <= i_demand_valid && i_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_demand_valid) begin
      d_seg_r  <= i_demand_seg;
      d_same_r <= same;
      d_step_r <= step;
      d_near_r <= near;
    end
  end

  function automatic logic [STREAMS-1:0] first_one(input logic [STREAMS-1:0] bits);
    first_one = bits & (~bits + 1'b1);
  endfunction

  // ==========================================================================
  // Probe choice
  // ==========================================================================

  logic [STREAMS-1:0]    want;
  logic [STREAMS-1:0]    pick;
  logic [STREAM_W-1:0]   rr_r;
  logic                  out_free;
  logic                  load;
  logic [SEG_W-1:0]      pick_seg;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      want[s] = stream_r[s].valid && (stream_r[s].confidence >= 2'(CONFIRMED))
             && (stream_r[s].ahead < stream_r[s].distance);
    end
  end

  // Round robin from the stream after the last one served
  always_comb begin
    logic found;
    pick  = '0;
    found = 1'b0;
    for (int i = 0; i < STREAMS; i++) begin
      logic [STREAM_W-1:0] s;
      s = rr_r + STREAM_W'(i);
      if (want[s] && !found) begin
        pick[s] = 1'b1;
        found   = 1'b1;
      end
    end
  end

  always_comb begin
    pick_seg = '0;
    for (int s = 0; s < STREAMS; s++) begin
      pick_seg |= pick[s] ? stream_r[s].next : '0;
    end
  end

  assign out_free = !o_pf_valid || i_pf_ready;
  assign load     = out_free && (pick != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pf_valid <= 1'b0;
      rr_r       <= '0;
    end else begin
      if (load) begin
        o_pf_valid <= 1'b1;
      end else if (i_pf_ready) begin
        o_pf_valid <= 1'b0;
      end
      if (load) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (pick[s]) begin
            rr_r <= STREAM_W'(s + 1);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_pf_seg <= pick_seg;
    end
  end

  // ==========================================================================
  // Stream update
  // ==========================================================================

  logic [STREAMS-1:0]    victim_rr;
  logic [STREAMS-1:0]    step_hit;
  logic [STREAMS-1:0]    near_hit;
  logic [STREAMS-1:0]    alloc;
  logic [STREAM_W-1:0]   alloc_r;
  logic [STREAMS-1:0]    late_hit;
  logic [STREAMS-1:0]    invalid;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      invalid[s] = !stream_r[s].valid;
    end
    victim_rr = '0;
    victim_rr[alloc_r] = 1'b1;
    step_hit  = '0;
    near_hit  = '0;
    alloc     = '0;
    late_hit  = '0;

    // A late prefetch belongs to the stream whose next segment the demand
    // was. That stream steps to it now, or already has if the demand was a
    // repeat of the segment just seen.
    if (d_late_r) begin
      late_hit = first_one((d_step_r != '0) ? d_step_r : d_same_r);
    end

    // A step wins over a repeat. An entry left behind by an earlier pass over
    // the same segments can hold the demand segment as its last one, and
    // letting that repeat block the step would break the live stream.
    if (d_valid_r && d_step_r != '0) begin
      step_hit = first_one(d_step_r);
    end else if (d_valid_r && d_same_r == '0) begin
      if (d_near_r != '0) begin
        near_hit = first_one(d_near_r);
      end else begin
        alloc = (invalid != '0) ? first_one(invalid) : victim_rr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        stream_r[s].valid <= 1'b0;
      end
      alloc_r  <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        stream_t entry;
        entry = stream_r[s];

        // probe sent
        if (load && pick[s]) begin
          entry.ahead = entry.ahead + 1'b1;
          entry.next  = entry.next + widen(entry.stride);
        end

        // the stream advanced by one stride
        if (step_hit[s]) begin
          entry.last = d_seg_r;
          if (entry.confidence != 2'd3) begin
            entry.confidence = entry.confidence + 1'b1;
          end
          if (entry.ahead != '0) begin
            entry.ahead = entry.ahead - 1'b1;
          end else begin
            entry.next = d_seg_r + widen(entry.stride);
          end
        end

        // a new stride, confirmed by the next equal one
        if (near_hit[s]) begin
          entry.stride     = stride_t'(d_seg_r - entry.last);
          entry.last       = d_seg_r;
          entry.confidence = 2'd1;
          entry.ahead      = '0;
          entry.next       = d_seg_r + widen(stride_t'(d_seg_r - stream_r[s].last));
        end

        if (alloc[s]) begin
          entry.valid      = 1'b1;
          entry.last       = d_seg_r;
          entry.stride     = '0;
          entry.confidence = 2'd0;
          entry.distance   = DIST_W'(DIST_START);
          entry.ahead      = '0;
          entry.next       = d_seg_r;
        end

        if (late_hit[s] && entry.distance != DIST_W'(DIST_MAX)) begin
          entry.distance = entry.distance + 1'b1;
        end

        stream_r[s] <= entry;
      end

      if (alloc != '0 && (invalid == '0)) begin
        alloc_r <= alloc_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pf_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pf_valid && !i_pf_ready) |=> o_pf_valid && $stable(o_pf_seg));

  a_one_update : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(step_hit | near_hit | alloc));

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_checks
    a_distance_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stream_r[s].valid |-> stream_r[s].ahead <= stream_r[s].distance
                            && stream_r[s].distance <= DIST_W'(DIST_MAX));
  end
`endif

endmodule
