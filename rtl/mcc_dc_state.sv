// ============================================================================
// mcc_dc_state.sv : descriptor cache entry state flops
// ============================================================================

module mcc_dc_state
  import mcc_pkg::*;
#(
  parameter int  SETS  = 256,
  localparam int SET_W = $clog2(SETS),
  localparam int WAY_W = $clog2(DESC_WAYS)
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_clear,

  // MSHR released and write buffer drained
  input  logic                            i_release,
  input  logic [SET_W-1:0]                i_release_set,
  input  logic [WAY_W-1:0]                i_release_way,
  input  logic                            i_drain,
  input  logic [SET_W-1:0]                i_drain_set,
  input  logic [WAY_W-1:0]                i_drain_way,

  // Fill installed
  input  logic                            i_fill,
  input  logic [SET_W-1:0]                i_fill_set,
  input  logic [WAY_W-1:0]                i_fill_way,
  input  logic                            i_fill_dirty,
  input  logic                            i_fill_bad,
  input  logic                            i_fill_pref,

  // Compare stage outcome in its set, also one-hot
  input  logic [SET_W-1:0]                i_set,
  input  logic [SETS-1:0]                 i_set_hot,
  input  logic [WAY_W-1:0]                i_hit_way,
  input  logic [WAY_W-1:0]                i_victim,
  input  logic [WAY_W-1:0]                i_flush_way,
  input  logic                            i_mark_upd,
  input  logic                            i_hold_hit,
  input  logic                            i_take,
  input  logic                            i_hit,
  input  logic                            i_touch,
  input  logic                            i_upd,
  input  logic                            i_set_dirty,
  input  logic                            i_clear_bad,
  input  logic                            i_lock,
  input  logic                            i_unlock,
  input  logic                            i_clean,

  // Rows of the compare stage's set
  output logic [DESC_WAYS-1:0]            o_valid,
  output logic [DESC_WAYS-1:0]            o_dirty,
  output logic [DESC_WAYS-1:0]            o_allowed,
  output logic [DESC_WAYS-1:0]            o_bad,
  output logic [DESC_WAYS-1:0]            o_pref,
  output logic [DESC_WAYS-2:0]            o_plru,

  // Rows of the fill's, the oldest held miss's and the probe's sets
  output logic [DESC_WAYS-1:0]            o_fill_valid,
  output logic [DESC_WAYS-1:0]            o_fill_dirty,
  output logic [DESC_WAYS-1:0]            o_fill_allowed,
  output logic [DESC_WAYS-2:0]            o_fill_plru,
  input  logic [SET_W-1:0]                i_hold_set,
  output logic [DESC_WAYS-1:0]            o_hold_allowed,
  input  logic [SET_W-1:0]                i_probe_set,
  output logic [DESC_WAYS-1:0]            o_probe_valid,

  // Every dirty flop, for the flush, and an update still pending on them
  output logic [SETS-1:0][DESC_WAYS-1:0]  o_dirty_all,
  output logic                            o_upd_pend
);

  logic [SETS-1:0][DESC_WAYS-1:0] valid_r;
  logic [SETS-1:0][DESC_WAYS-1:0] dirty_r;
  logic [SETS-1:0][DESC_WAYS-1:0] lock_r;
  logic [SETS-1:0][DESC_WAYS-1:0] own_r;
  logic [SETS-1:0][DESC_WAYS-1:0] inwb_r;
  logic [SETS-1:0][DESC_WAYS-1:0] bad_r;
  logic [SETS-1:0][DESC_WAYS-1:0] pref_r;
  logic [SETS-1:0][DESC_WAYS-2:0] plru_r;

  // Tree pseudo-LRU: node 0 is the root, node 1+h the halves, node 3+q the quarters
  function automatic logic [DESC_WAYS-2:0] plru_touch(input logic [DESC_WAYS-2:0] bits,
                                                      input logic [WAY_W-1:0]     way);
    plru_touch                         = bits;
    plru_touch[0]                      = !way[2];
    plru_touch[1 + int'(way[2])]       = !way[1];
    plru_touch[3 + int'(way[2:1])]     = !way[0];
  endfunction

  // ==========================================================================
  // Pending update of the compare stage
  // ==========================================================================

  // The in-write-buffer and dirty bits that the compare stage sets are
  // registered and written a cycle later, off the compare stage's paths.
  // Every row read sees them through the bypass below.
  logic             pend_inwb_nxt;
  logic             pend_dirty_nxt;
  logic             pend_inwb_r;
  logic             pend_dirty_r;
  logic [SET_W-1:0] pend_set_r;
  logic [WAY_W-1:0] pend_way_r;

  assign pend_inwb_nxt  = i_mark_upd || (i_hit && i_upd);
  assign pend_dirty_nxt = i_mark_upd || (i_hit && i_set_dirty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pend_inwb_r  <= 1'b0;
      pend_dirty_r <= 1'b0;
    end else begin
      pend_inwb_r  <= pend_inwb_nxt;
      pend_dirty_r <= pend_dirty_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_set_r <= i_set;
    pend_way_r <= i_hit_way;
  end

  // Pending bits of one set's row
  function automatic logic [DESC_WAYS-1:0] pend_row(input logic             pend,
                                                    input logic [SET_W-1:0] pend_set,
                                                    input logic [WAY_W-1:0] pend_way,
                                                    input logic [SET_W-1:0] set);
    pend_row = '0;
    if (pend && set == pend_set) begin
      pend_row[pend_way] = 1'b1;
    end
  endfunction

  assign o_upd_pend = pend_inwb_r || pend_dirty_r;

  logic [DESC_WAYS-1:0] pend_inwb_row;
  logic [DESC_WAYS-1:0] pend_dirty_row;
  logic [DESC_WAYS-1:0] pend_fill_inwb_row;
  logic [DESC_WAYS-1:0] pend_fill_dirty_row;
  logic [DESC_WAYS-1:0] pend_hold_inwb_row;

  assign pend_inwb_row       = pend_row(pend_inwb_r, pend_set_r, pend_way_r, i_set);
  assign pend_dirty_row      = pend_row(pend_dirty_r, pend_set_r, pend_way_r, i_set);
  assign pend_fill_inwb_row  = pend_row(pend_inwb_r, pend_set_r, pend_way_r, i_fill_set);
  assign pend_fill_dirty_row = pend_row(pend_dirty_r, pend_set_r, pend_way_r, i_fill_set);
  assign pend_hold_inwb_row  = pend_row(pend_inwb_r, pend_set_r, pend_way_r, i_hold_set);

  // ==========================================================================
  // Reads
  // ==========================================================================

  // The compare stage's rows are chosen by its one-hot set, which takes no
  // decode; they lie on its latest paths
  logic [DESC_WAYS-1:0] set_valid;
  logic [DESC_WAYS-1:0] set_dirty;
  logic [DESC_WAYS-1:0] set_busy;
  logic [DESC_WAYS-1:0] set_bad;
  logic [DESC_WAYS-1:0] set_pref;
  logic [DESC_WAYS-2:0] set_plru;

  always_comb begin
    set_valid = '0;
    set_dirty = '0;
    set_busy  = '0;
    set_bad   = '0;
    set_pref  = '0;
    set_plru  = '0;
    for (int s = 0; s < SETS; s++) begin
      if (i_set_hot[s]) begin
        set_valid = set_valid | valid_r[s];
        set_dirty = set_dirty | dirty_r[s];
        set_busy  = set_busy | lock_r[s] | own_r[s] | inwb_r[s];
        set_bad   = set_bad | bad_r[s];
        set_pref  = set_pref | pref_r[s];
        set_plru  = set_plru | plru_r[s];
      end
    end
  end

  assign o_valid        = set_valid;
  assign o_dirty        = set_dirty | pend_dirty_row;
  assign o_allowed      = ~(set_busy | pend_inwb_row);
  assign o_bad          = set_bad;
  assign o_pref         = set_pref;
  assign o_plru         = set_plru;

  assign o_fill_valid   = valid_r[i_fill_set];
  assign o_fill_dirty   = dirty_r[i_fill_set] | pend_fill_dirty_row;
  assign o_fill_allowed = ~(lock_r[i_fill_set] | own_r[i_fill_set] | inwb_r[i_fill_set]
                            | pend_fill_inwb_row);
  assign o_fill_plru    = plru_r[i_fill_set];
  assign o_hold_allowed = ~(lock_r[i_hold_set] | own_r[i_hold_set] | inwb_r[i_hold_set]
                            | pend_hold_inwb_row);
  assign o_probe_valid  = valid_r[i_probe_set];

  // The flush reads this only while no update is pending (o_upd_pend)
  assign o_dirty_all    = dirty_r;

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      dirty_r <= '0;
      lock_r  <= '0;
      own_r   <= '0;
      inwb_r  <= '0;
      bad_r   <= '0;
      pref_r  <= '0;
      plru_r  <= '0;
    end else begin
      // Pending update first, so that every write of this cycle wins over it
      if (pend_inwb_r) begin
        inwb_r[pend_set_r][pend_way_r] <= 1'b1;
      end
      if (pend_dirty_r) begin
        dirty_r[pend_set_r][pend_way_r] <= 1'b1;
      end

      // MSHR released
      if (i_release) begin
        own_r[i_release_set][i_release_way] <= 1'b0;
      end

      // Write buffer drained
      if (i_drain) begin
        inwb_r[i_drain_set][i_drain_way] <= 1'b0;
      end

      // Fill installed, dirty when a mark was applied on the way in
      if (i_fill) begin
        valid_r[i_fill_set][i_fill_way] <= 1'b1;
        dirty_r[i_fill_set][i_fill_way] <= i_fill_dirty;
        bad_r[i_fill_set][i_fill_way]   <= i_fill_bad;
        pref_r[i_fill_set][i_fill_way]  <= i_fill_pref;
        plru_r[i_fill_set]              <= plru_touch(plru_r[i_fill_set], i_fill_way);
      end

      // The compare stage's writes, in its one-hot set
      for (int s = 0; s < SETS; s++) begin
        if (i_set_hot[s]) begin
          // Held miss found its segment cached
          if (i_hold_hit) begin
            own_r[s][i_hit_way] <= 1'b1;
          end

          // Victim taken by a miss
          if (i_take) begin
            valid_r[s][i_victim] <= 1'b0;
            dirty_r[s][i_victim] <= 1'b0;
            own_r[s][i_victim]   <= 1'b1;
            pref_r[s][i_victim]  <= 1'b0;
          end

          // Hit
          if (i_hit) begin
            if (i_touch) begin
              plru_r[s]            <= plru_touch(plru_r[s], i_hit_way);
              pref_r[s][i_hit_way] <= 1'b0;
            end
            if (i_clear_bad) begin
              bad_r[s][i_hit_way] <= 1'b0;
            end
            if (i_lock) begin
              lock_r[s][i_hit_way] <= 1'b1;
              own_r[s][i_hit_way]  <= 1'b1;
            end
            if (i_unlock) begin
              lock_r[s][i_hit_way] <= 1'b0;
            end
          end

          // Flush write-back
          if (i_clean) begin
            dirty_r[s][i_flush_way] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_locked_never_victim : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_take |-> !lock_r[i_set][i_victim] && !own_r[i_set][i_victim] && !inwb_r[i_set][i_victim]
               && !pend_inwb_row[i_victim]);
  a_pf_fill_clean : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_fill && i_fill_pref |-> !dirty_r[i_fill_set][i_fill_way] && !own_r[i_fill_set][i_fill_way]
                              && !pend_fill_dirty_row[i_fill_way]);
  // A pending update sets bits of a way that stays cached in its set
  a_pend_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_upd_pend |-> valid_r[pend_set_r][pend_way_r]);
  // Nothing clears a pending in-write-buffer bit in its cycle
  a_pend_no_drain : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    pend_inwb_r && i_drain |-> !(i_drain_set == pend_set_r && i_drain_way == pend_way_r));
  // The one-hot set is the set of every write and read above; the compare
  // stage's outcomes come only while it holds a request
  a_set_hot : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_hold_hit || i_take || i_hit || i_clean |-> i_set_hot == SETS'(1) << i_set);
`endif

endmodule
