// ============================================================================
// mcc_desc_prefetch.sv : stream detector for descriptor prefetch
// ============================================================================

module mcc_desc_prefetch
  import mcc_pkg::*;
#(
    parameter int STREAMS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,    // capacity alone is used
    /* verilator lint_on UNUSEDSIGNAL */

    // Demand segments seen by the descriptor pipeline
    input logic             i_demand_valid,
    input logic [SEG_W-1:0] i_demand_seg,

    // Demand miss that merged into a prefetch still in flight, in the same
    // cycle as its demand segment
    input logic i_late,

    // Prefetch probes
    output logic             o_pf_valid,
    input  logic             i_pf_ready,
    output logic [SEG_W-1:0] o_pf_seg
);

  localparam int STREAM_W = $clog2(STREAMS);
  localparam int STRIDE_W = 8;  // signed, segments
  localparam int WINDOW = 64;  // largest stride learned, exclusive
  localparam int DIST_W = 4;
  localparam int DIST_START = 2;
  localparam int DIST_MAX = 8;
  localparam int CONFIRMED = 2;
  // Next probe less last segment: stride x (ahead + 1), signed
  localparam int OFF_W = $clog2(WINDOW * (DIST_MAX + 1)) + 1;
  // Demand compare: low part subtracted, high part compared
  localparam int LO_W = STRIDE_W;
  localparam int HI_W = SEG_W - LO_W;
  // Probe segment: low part added, high part stepped by one at most
  localparam int PLO_W = OFF_W;
  localparam int PHI_W = SEG_W - PLO_W;

  typedef logic signed [STRIDE_W-1:0] stride_t;
  typedef logic signed [OFF_W-1:0] off_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [HI_W-1:0] hi_t;

  typedef struct packed {
    logic              valid;
    logic [SEG_W-1:0]  last;
    stride_t           stride;
    logic [1:0]        confidence;
    logic [DIST_W-1:0] distance;
    logic [DIST_W-1:0] ahead;       // probes issued beyond last
    off_t              off;         // next probe less last
  } stream_t;

  // Demand segment against one last segment
  typedef struct packed {
    logic in_win;  // within the window either side, or equal
    lo_t  lo;      // low bits of the difference
  } window_t;

  stream_t [STREAMS-1:0] stream_r;

  // An update is decided in one cycle and written into the table in the
  // next. Until then every reader sees the table through it (eff).
  logic    [STREAMS-1:0] upd_r;  // stream of the pending update
  logic    [STREAMS-1:0] pend_step_r;
  logic    [STREAMS-1:0] pend_near_r;
  logic    [STREAMS-1:0] pend_alloc_r;
  logic    [STREAMS-1:0] pend_late_r;
  logic    [  SEG_W-1:0] upd_seg_r;  // its last segment
  stride_t               pend_stride_r;  // its stride after a near hit
  stream_t [STREAMS-1:0] eff;

  function automatic off_t widen(input stride_t stride);
    widen = {{(OFF_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
  endfunction

  // Lowest set bit, by a prefix OR rather than an adder
  function automatic logic [STREAMS-1:0] first_one(input logic [STREAMS-1:0] bits);
    logic seen;
    seen      = 1'b0;
    first_one = '0;
    for (int s = 0; s < STREAMS; s++) begin
      first_one[s] = bits[s] && !seen;
      seen         = seen || bits[s];
    end
  endfunction

  // The difference seg - last in the window, with no carry over the high
  // part. The low parts are subtracted, and the high part of last is
  // compared with the demand's high part, less one and plus one, which the
  // input stage adds ahead. When near, lo is the signed difference.
  function automatic window_t window_of(input logic [SEG_W-1:0] seg, input hi_t seg_hi_dec,
                                        input hi_t seg_hi_inc, input logic [SEG_W-1:0] last);
    logic [LO_W:0] lo_diff;
    hi_t           last_hi;
    logic          borrow;
    logic          hi_zero;
    logic          hi_minus;
    lo_diff = {1'b0, seg[LO_W-1:0]} - {1'b0, last[LO_W-1:0]};
    borrow = lo_diff[LO_W];
    last_hi = last[SEG_W-1:LO_W];
    // difference in [0, 2^LO_W) and in [-2^LO_W, 0)
    hi_zero = borrow ? (seg_hi_dec == last_hi) : (seg[SEG_W-1:LO_W] == last_hi);
    hi_minus = borrow ? (seg[SEG_W-1:LO_W] == last_hi) : (seg_hi_inc == last_hi);
    window_of.lo = lo_diff[LO_W-1:0];
    window_of.in_win = (hi_zero && (lo_diff[LO_W-1:0] < LO_W'(WINDOW)))
                  || (hi_minus && (lo_diff[LO_W-1:0] > LO_W'(-WINDOW)));
  endfunction

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic             in_req_r;
  logic             in_valid_r;
  logic             in_late_r;
  logic [SEG_W-1:0] in_seg_r;
  hi_t              in_hi_dec_r;
  hi_t              in_hi_inc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_req_r   <= 1'b0;
      in_valid_r <= 1'b0;
      in_late_r  <= 1'b0;
    end else begin
      in_req_r   <= i_demand_valid;
      // Repeats of the segment just seen are dropped: the lines of one
      // segment arrive back to back
      in_valid_r <= i_demand_valid && !(in_valid_r && i_demand_seg == in_seg_r);
      in_late_r  <= i_demand_valid && i_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_demand_valid) begin
      in_seg_r    <= i_demand_seg;
      in_hi_dec_r <= i_demand_seg[SEG_W-1:LO_W] - 1'b1;
      in_hi_inc_r <= i_demand_seg[SEG_W-1:LO_W] + 1'b1;
    end
  end

  // ==========================================================================
  // Table bound
  // ==========================================================================

  // CAPACITY split as the probe segment is, with its high part less one and
  // plus one, so that the probe stage compares only against registers
  logic [PLO_W-1:0] cap_lo_r;
  logic [  PHI_W:0] cap_hi_r;
  logic [  PHI_W:0] cap_hi_dec_r;
  logic [  PHI_W:0] cap_hi_inc_r;
  logic             cap_hi_nz_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_lo_r     <= '0;
      cap_hi_r     <= '0;
      cap_hi_dec_r <= '0;
      cap_hi_inc_r <= '0;
      cap_hi_nz_r  <= 1'b0;
    end else begin
      cap_lo_r     <= i_cfg.capacity[PLO_W-1:0];
      cap_hi_r     <= {1'b0, i_cfg.capacity[SEG_W-1:PLO_W]};
      cap_hi_dec_r <= {1'b0, i_cfg.capacity[SEG_W-1:PLO_W]} - 1'b1;
      cap_hi_inc_r <= {1'b0, i_cfg.capacity[SEG_W-1:PLO_W]} + 1'b1;
      cap_hi_nz_r  <= i_cfg.capacity[SEG_W-1:PLO_W] != '0;
    end
  end

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  // Every stream is compared with the demand one cycle before its update.
  // The stream that the update stage changes in that same cycle is compared
  // with the updating segment instead, which becomes its last one, and its
  // step is checked at the update against the stride it then has.
  logic                  d_valid_r;
  logic                  d_late_r;
  logic    [  SEG_W-1:0] d_seg_r;
  logic    [STREAMS-1:0] d_same_r;
  logic    [STREAMS-1:0] d_step_r;
  logic    [STREAMS-1:0] d_near_r;
  lo_t     [STREAMS-1:0] d_lo_r;
  logic                  d_fwd_same_r;
  logic                  d_fwd_near_r;
  lo_t                   d_fwd_lo_r;
  // The demand's difference to the updating segment against each stream's
  // stride and each near difference, one of which becomes that stream's
  // stride, so that the update stage only selects the step
  logic    [STREAMS-1:0] d_fwd_stride_r;
  logic    [STREAMS-1:0] d_fwd_diff_r;
  lo_t     [STREAMS-1:0] diff;  // update stage's differences

  window_t [STREAMS-1:0] window;
  window_t               fwd_window;
  logic    [STREAMS-1:0] c_same;
  logic    [STREAMS-1:0] c_step;
  logic    [STREAMS-1:0] c_near;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      window[s] = window_of(in_seg_r, in_hi_dec_r, in_hi_inc_r, eff[s].last);
      c_same[s] = eff[s].valid && window[s].in_win && (window[s].lo == '0);
      c_near[s] = eff[s].valid && window[s].in_win && (window[s].lo != '0);
      c_step[s] = c_near[s] && (window[s].lo == lo_t'(eff[s].stride));
    end
    fwd_window = window_of(in_seg_r, in_hi_dec_r, in_hi_inc_r, d_seg_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_late_r  <= 1'b0;
    end else begin
      d_valid_r <= in_valid_r;
      d_late_r  <= in_late_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_req_r) begin
      d_seg_r  <= in_seg_r;
      d_same_r <= c_same;
      d_step_r <= c_step;
      d_near_r <= c_near;
      for (int s = 0; s < STREAMS; s++) begin
        d_lo_r[s] <= window[s].lo;
      end
      d_fwd_same_r <= fwd_window.in_win && (fwd_window.lo == '0);
      d_fwd_near_r <= fwd_window.in_win && (fwd_window.lo != '0);
      d_fwd_lo_r   <= fwd_window.lo;
      for (int s = 0; s < STREAMS; s++) begin
        d_fwd_stride_r[s] <= fwd_window.lo == lo_t'(eff[s].stride);
        d_fwd_diff_r[s]   <= fwd_window.lo == diff[s];
      end
    end
  end

  // ==========================================================================
  // Probe choice
  // ==========================================================================

  // A stream is picked one cycle ahead of its probe, and the probe goes out
  // only if the stream still wants one then. The stream picked last is left
  // out of the next pick, since its probe count is not yet updated.
  logic        [ STREAMS-1:0] want;
  logic        [ STREAMS-1:0] pick;
  logic        [ STREAMS-1:0] pick_r;
  logic        [ STREAMS-1:0] probe;
  logic        [STREAM_W-1:0] rr_r;
  logic                       load;
  logic        [   SEG_W-1:0] probe_last;
  off_t                       probe_off;

  // Probe stage ahead of the output
  logic                       pr_valid_r;
  logic signed [   PLO_W+1:0] pr_low_r;
  logic        [   PHI_W-1:0] pr_hi_r;
  logic        [   PHI_W-1:0] pr_hi_dec_r;
  logic        [   PHI_W-1:0] pr_hi_inc_r;
  // The high part that the output selects against CAPACITY's: below it or
  // equal, for the part less one, as it is and plus one
  logic                       pr_dec_lt_r;
  logic                       pr_dec_eq_r;
  logic                       pr_mid_lt_r;
  logic                       pr_mid_eq_r;
  logic                       pr_inc_lt_r;
  logic                       pr_inc_eq_r;
  logic                       pr_in_table;
  logic                       out_free;
  logic                       pr_free;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      want[s] = eff[s].valid && (eff[s].confidence >= 2'(CONFIRMED))
             && (eff[s].ahead < eff[s].distance);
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
      if (want[s] && !pick_r[s] && !found) begin
        pick[s] = 1'b1;
        found   = 1'b1;
      end
    end
  end

  assign out_free = !o_pf_valid || i_pf_ready;
  assign pr_free  = !pr_valid_r || out_free;
  assign probe    = pr_free ? (pick_r & want) : '0;
  assign load     = probe != '0;

  always_comb begin
    probe_last = '0;
    probe_off  = '0;
    for (int s = 0; s < STREAMS; s++) begin
      probe_last |= pick_r[s] ? eff[s].last : '0;
      probe_off |= pick_r[s] ? eff[s].off : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r     <= '0;
      pr_valid_r <= 1'b0;
      o_pf_valid <= 1'b0;
      rr_r       <= '0;
    end else begin
      pick_r <= pick;
      if (pr_free) begin
        pr_valid_r <= load;
      end
      // A probe outside the descriptor table is dropped here. Its stream
      // counts it as issued and keeps training.
      if (out_free) begin
        o_pf_valid <= pr_valid_r && pr_in_table;
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (probe[s]) begin
          rr_r <= STREAM_W'(s + 1);
        end
      end
    end
  end

  // Probe segment: last + off, the low part added here and the high part
  // stepped by one at most, chosen at the output
  logic signed [PLO_W+1:0] probe_low;
  logic signed [PLO_W+1:0] probe_last_low;
  logic signed [PLO_W+1:0] probe_off_wide;

  assign probe_last_low = {2'b00, probe_last[PLO_W-1:0]};
  assign probe_off_wide = {{2{probe_off[OFF_W-1]}}, probe_off};
  assign probe_low      = probe_last_low + probe_off_wide;

  always_ff @(posedge i_clk) begin
    if (load) begin
      pr_low_r <= probe_low;
      pr_hi_r <= probe_last[SEG_W-1:PLO_W];
      pr_hi_dec_r <= probe_last[SEG_W-1:PLO_W] - 1'b1;
      pr_hi_inc_r <= probe_last[SEG_W-1:PLO_W] + 1'b1;
      // Below segment 0 when the part less one wraps. The part plus one
      // never reaches CAPACITY's high part after a wrap.
      pr_dec_lt_r <= (probe_last[SEG_W-1:PLO_W] != '0)
          && ({1'b0, probe_last[SEG_W-1:PLO_W]} < cap_hi_inc_r);
      pr_dec_eq_r <= (probe_last[SEG_W-1:PLO_W] != '0)
          && ({1'b0, probe_last[SEG_W-1:PLO_W]} == cap_hi_inc_r);
      pr_mid_lt_r <= {1'b0, probe_last[SEG_W-1:PLO_W]} < cap_hi_r;
      pr_mid_eq_r <= {1'b0, probe_last[SEG_W-1:PLO_W]} == cap_hi_r;
      pr_inc_lt_r <= cap_hi_nz_r && ({1'b0, probe_last[SEG_W-1:PLO_W]} < cap_hi_dec_r);
      pr_inc_eq_r <= cap_hi_nz_r && ({1'b0, probe_last[SEG_W-1:PLO_W]} == cap_hi_dec_r);
    end
  end

  // Probe below CAPACITY, from the selected high part's compare and the low
  // part's
  always_comb begin
    logic lo_lt;
    lo_lt = pr_low_r[PLO_W-1:0] < cap_lo_r;
    if (pr_low_r[PLO_W+1]) begin
      pr_in_table = pr_dec_lt_r || (pr_dec_eq_r && lo_lt);
    end else if (pr_low_r[PLO_W]) begin
      pr_in_table = pr_inc_lt_r || (pr_inc_eq_r && lo_lt);
    end else begin
      pr_in_table = pr_mid_lt_r || (pr_mid_eq_r && lo_lt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && pr_valid_r) begin
      o_pf_seg[PLO_W-1:0] <= pr_low_r[PLO_W-1:0];
      if (pr_low_r[PLO_W+1]) begin
        o_pf_seg[SEG_W-1:PLO_W] <= pr_hi_dec_r;
      end else if (pr_low_r[PLO_W]) begin
        o_pf_seg[SEG_W-1:PLO_W] <= pr_hi_inc_r;
      end else begin
        o_pf_seg[SEG_W-1:PLO_W] <= pr_hi_r;
      end
    end
  end

  // ==========================================================================
  // Stream update
  // ==========================================================================

  logic                   fwd_step;
  logic    [ STREAMS-1:0] same;
  logic    [ STREAMS-1:0] step;
  logic    [ STREAMS-1:0] near;
  logic    [ STREAMS-1:0] victim_rr;
  logic    [ STREAMS-1:0] step_hit;
  logic    [ STREAMS-1:0] near_hit;
  logic    [ STREAMS-1:0] alloc;
  logic    [STREAM_W-1:0] alloc_r;
  logic    [ STREAMS-1:0] late_hit;
  logic    [ STREAMS-1:0] invalid;
  logic    [ STREAMS-1:0] near_first;
  stride_t                near_stride;

  always_comb begin
    fwd_step = d_fwd_near_r && (((pend_step_r & d_fwd_stride_r) != '0)
                             || ((pend_near_r & d_fwd_diff_r) != '0));
    for (int s = 0; s < STREAMS; s++) begin
      same[s]    = upd_r[s] ? d_fwd_same_r : d_same_r[s];
      step[s]    = upd_r[s] ? fwd_step : d_step_r[s];
      near[s]    = upd_r[s] ? d_fwd_near_r : d_near_r[s];
      diff[s]    = upd_r[s] ? d_fwd_lo_r : d_lo_r[s];
      invalid[s] = !eff[s].valid;
    end
    victim_rr          = '0;
    victim_rr[alloc_r] = 1'b1;
    step_hit           = '0;
    near_hit           = '0;
    alloc              = '0;
    late_hit           = '0;

    // A late prefetch belongs to the stream whose next segment the demand
    // was. That stream steps to it now, or already has if the demand was a
    // repeat of the segment just seen.
    if (d_late_r) begin
      late_hit = first_one((step != '0) ? step : same);
    end

    // A step wins over a repeat. An entry left behind by an earlier pass over
    // the same segments can hold the demand segment as its last one, and
    // letting that repeat block the step would break the live stream.
    if (d_valid_r && step != '0) begin
      step_hit = first_one(step);
    end else if (d_valid_r && same == '0) begin
      if (near != '0) begin
        near_hit = first_one(near);
      end else begin
        alloc = (invalid != '0) ? first_one(invalid) : victim_rr;
      end
    end
  end

  // New stride of a near hit, from the first near stream whether or not
  // the hit is taken
  always_comb begin
    near_first  = first_one(near);
    near_stride = '0;
    for (int s = 0; s < STREAMS; s++) begin
      near_stride |= near_first[s] ? stride_t'(diff[s]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_r        <= '0;
      pend_step_r  <= '0;
      pend_near_r  <= '0;
      pend_alloc_r <= '0;
      pend_late_r  <= '0;
      alloc_r      <= '0;
    end else begin
      upd_r        <= step_hit | near_hit | alloc;
      pend_step_r  <= step_hit;
      pend_near_r  <= near_hit;
      pend_alloc_r <= alloc;
      pend_late_r  <= late_hit;
      if (alloc != '0 && (invalid == '0)) begin
        alloc_r <= alloc_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    upd_seg_r    <= d_seg_r;
    pend_stride_r <= near_stride;
  end

  // Offsets a stride on either side and two strides on, from the registers
  // alone, so that the pending update and the late probe only select
  (* keep *)off_t [STREAMS-1:0] off_up;
  (* keep *)off_t [STREAMS-1:0] off_down;
  off_t [STREAMS-1:0] off_two;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      off_up[s]   = stream_r[s].off + widen(stream_r[s].stride);
      off_down[s] = stream_r[s].off - widen(stream_r[s].stride);
      off_two[s]  = widen(stream_r[s].stride) <<< 1;
    end
  end

  // The table through its pending update
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      eff[s] = stream_r[s];
      if (upd_r[s]) begin
        eff[s].last = upd_seg_r;
      end

      // the stream advanced by one stride, and next stays where it was
      if (pend_step_r[s]) begin
        if (stream_r[s].confidence != 2'd3) begin
          eff[s].confidence = stream_r[s].confidence + 1'b1;
        end
        if (stream_r[s].ahead != '0) begin
          eff[s].ahead = stream_r[s].ahead - 1'b1;
          eff[s].off   = off_down[s];
        end else begin
          eff[s].off = widen(stream_r[s].stride);
        end
      end

      // a new stride, confirmed by the next equal one
      if (pend_near_r[s]) begin
        eff[s].stride     = pend_stride_r;
        eff[s].confidence = 2'd1;
        eff[s].ahead      = '0;
        eff[s].off        = widen(pend_stride_r);
      end

      if (pend_alloc_r[s]) begin
        eff[s].valid      = 1'b1;
        eff[s].stride     = '0;
        eff[s].confidence = 2'd0;
        eff[s].distance   = DIST_W'(DIST_START);
        eff[s].ahead      = '0;
        eff[s].off        = '0;
      end

      if (pend_late_r[s] && stream_r[s].distance != DIST_W'(DIST_MAX)) begin
        eff[s].distance = stream_r[s].distance + 1'b1;
      end
    end
  end

  // A probe goes out only on a confirmed stream, so never beside a pending
  // near hit or allocation, and its offset is one stride past eff's
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        stream_r[s].valid <= 1'b0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        stream_t entry;
        entry = eff[s];
        if (probe[s]) begin
          entry.ahead = eff[s].ahead + 1'b1;
          if (!pend_step_r[s]) begin
            entry.off = off_up[s];
          end else if (stream_r[s].ahead != '0) begin
            entry.off = stream_r[s].off;
          end else begin
            entry.off = off_two[s];
          end
        end
        stream_r[s] <= entry;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pf_valid && !i_pf_ready) |=> o_pf_valid && $stable(
      o_pf_seg
  ));

  a_pr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pr_valid_r && !out_free) |=> pr_valid_r && $stable(
      pr_low_r
  ) && $stable(
      pr_hi_r
  ));

  // A probe goes out exactly when it lies in the descriptor table
  logic signed [SEG_W+1:0] probe_full_r;
  logic        [SEG_W+1:0] probe_cap_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      probe_full_r <= $signed({2'b00, probe_last}) + (SEG_W + 2)'(probe_off);
      probe_cap_r  <= {1'b0, cap_hi_r, cap_lo_r};
    end
  end

  a_probe_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pr_valid_r && out_free) |=> o_pf_valid == ($past(
      probe_full_r
  ) >= 0 && $past(
      probe_full_r
  ) < $signed(
      $past(probe_cap_r)
  )));

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_r));

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(step_hit | near_hit | alloc));

  // The probe is the picked stream's last segment plus its offset
  logic [SEG_W-1:0] probe_seg_r;

  always_ff @(posedge i_clk) begin
    if (load) begin
      probe_seg_r <= probe_last + SEG_W'(probe_off);
    end
  end

  a_probe_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pr_valid_r && out_free) |=> o_pf_seg == $past(
      probe_seg_r
  ));

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_checks
    // The compare of a stream, forwarded or not, is the full difference
    // against the stream as it stands at the update
    logic [SEG_W-1:0] delta;
    assign delta = d_seg_r - eff[s].last;

    a_compare_fresh :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (d_valid_r || d_late_r)
      |-> same[s] == (eff[s].valid && delta == '0)
          && near[s] == (eff[s].valid && delta != '0
                         && (delta < SEG_W'(WINDOW) || delta > SEG_W'(-WINDOW)))
          && step[s] == (eff[s].valid && eff[s].stride != '0
                         && delta == SEG_W'(eff[s].stride))
          && (!near[s] || diff[s] == lo_t'(delta)));

    a_distance_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eff[s].valid |-> eff[s].ahead <= eff[s].distance
                       && eff[s].distance <= DIST_W'(DIST_MAX));

    a_stride_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eff[s].valid |-> eff[s].stride > -stride_t'(WINDOW) && eff[s].stride < stride_t'(WINDOW));

    a_off_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eff[s].valid |-> int'(eff[s].off) == int'(eff[s].stride) * (int'(eff[s].ahead) + 1));

    a_probe_confirmed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      probe[s] |-> !pend_near_r[s] && !pend_alloc_r[s]);
  end
`endif

endmodule
