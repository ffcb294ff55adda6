// ============================================================================
// mcc_ma_select.sv : longest-wait choice with class shares
// ============================================================================

module mcc_ma_select
  import mcc_pkg::*;
#(
  parameter int CANDIDATES = 9,
  parameter int SHARE      = 8,
  parameter int WP_BOUND   = 16
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  input  logic [CANDIDATES-1:0]               i_valid,
  input  logic [CANDIDATES-1:0]               i_eligible,
  input  logic [CANDIDATES-1:0]               i_background,
  input  logic [CANDIDATES-1:0]               i_write_path,
  input  logic [CANDIDATES-1:0]               i_bg_first,
  input  logic [CANDIDATES-1:0]               i_bg_last,
  input  logic [CANDIDATES-1:0][AGE_W-1:0]    i_wait,
  input  logic [CANDIDATES-1:0][CANDIDATES-1:0] i_older,

  output logic                                o_valid,
  output logic [CANDIDATES-1:0]               o_grant,
  output logic                                o_bg_slot
);

  localparam int SHARE_W = $clog2(SHARE);

  // ==========================================================================
  // Pairwise wait order
  // ==========================================================================

  // beats[a][b]: candidate a has waited longer than b. The order comes from
  // mcc_ma_age, which keeps it for any wait; it is total, so every set has
  // one winner. The waits themselves serve the checks.
  logic [CANDIDATES-1:0][AGE_W-1:0]      wait_c;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] beats;

  assign wait_c = i_wait;
  assign beats  = i_older;

  function automatic logic [CANDIDATES-1:0] oldest(input logic [CANDIDATES-1:0] set,
                                                   input logic [CANDIDATES-1:0][CANDIDATES-1:0] win);
    for (int a = 0; a < CANDIDATES; a++) begin
      oldest[a] = set[a];
      for (int b = 0; b < CANDIDATES; b++) begin
        if (set[b] && win[b][a]) begin
          oldest[a] = 1'b0;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Class choice
  // ==========================================================================

  localparam int WP_W = $clog2(WP_BOUND);

  logic [CANDIDATES-1:0] demand_set;
  logic [CANDIDATES-1:0] background_set;
  logic [CANDIDATES-1:0] wp_set;
  logic                  demand_any;
  logic                  demand_waiting;
  logic                  bg_waiting;
  logic                  background_any;
  logic                  wp_any;
  logic                  wp_waiting;
  logic                  bg_due;
  logic                  wp_due;
  logic                  wp_granted;
  logic                  take_background;
  logic [SHARE_W-1:0]    share_r;
  logic [WP_W-1:0]       wp_pass_r;

  // Background may take a cycle in which waiting demand is held (bank
  // spacing, a held row, a full channel) only when its share is due, so that
  // it never gets more than one slot in eight while demand waits
  assign demand_waiting = (i_valid & ~i_background) != '0;
  assign bg_waiting     = (i_eligible & i_background) != '0;
  assign demand_set     = i_eligible & ~i_background;
  assign background_set = i_eligible & i_background & {CANDIDATES{!demand_waiting || bg_due}};
  assign wp_set         = demand_set & i_write_path;
  assign demand_any     = |demand_set;
  assign background_any = |background_set;
  assign wp_any         = |wp_set;
  assign wp_waiting     = (i_valid & i_write_path & ~i_background) != '0;
  assign bg_due         = (share_r == SHARE_W'(SHARE - 1));
  assign wp_due         = (wp_pass_r == WP_W'(WP_BOUND - 1));

  // Class order, folded into the pairwise order so that eligibility passes
  // only the last stage of the choice:
  //  - demand before background, but background first when its share is due
  //  - within demand the write path (the burst writer's reads and writes)
  //    after the rest, so that host reads do not queue behind a backlog of
  //    write groups, but first once one has waited WP_BOUND cycles
  //  - within background prefetch fills first and scrub last. Prefetch fills
  //    need about one slot in nine under streams, nearly all of the
  //    background share, and scrub has no deadline.
  //  - then the longer wait
  logic [CANDIDATES-1:0]                 dem_first;
  logic [CANDIDATES-1:0][1:0]            bg_rank;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] beats_all;

  always_comb begin
    for (int c = 0; c < CANDIDATES; c++) begin
      dem_first[c] = wp_due ? i_write_path[c] : !i_write_path[c];
      bg_rank[c]   = i_bg_first[c] ? 2'd2 : i_bg_last[c] ? 2'd0 : 2'd1;
    end
    for (int a = 0; a < CANDIDATES; a++) begin
      for (int b = 0; b < CANDIDATES; b++) begin
        if (i_background[a] != i_background[b]) begin
          beats_all[a][b] = (i_background[a] == bg_due);
        end else if (i_background[a]) begin
          beats_all[a][b] = (bg_rank[a] > bg_rank[b])
                         || (bg_rank[a] == bg_rank[b] && beats[a][b]);
        end else begin
          beats_all[a][b] = (dem_first[a] && !dem_first[b])
                         || (dem_first[a] == dem_first[b] && beats[a][b]);
        end
      end
    end
  end

  assign o_valid         = demand_any || background_any;
  assign o_grant         = oldest(demand_set | background_set, beats_all);
  assign take_background = (o_grant & i_background) != '0;
  assign o_bg_slot       = take_background && demand_waiting;
  assign wp_granted      = (o_grant & i_write_path & ~i_background) != '0;

  // Demand grants counted only while background waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r <= '0;
    end else if (take_background) begin
      share_r <= '0;
    end else if (demand_any && bg_waiting && share_r != SHARE_W'(SHARE - 1)) begin
      share_r <= share_r + 1'b1;
    end
  end

  // Cycles a write-path command has waited since the last write-path grant,
  // eligible or not, so that a command that is eligible only now and then
  // still comes due
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wp_pass_r <= '0;
    end else if (wp_granted || !wp_waiting) begin
      wp_pass_r <= '0;
    end else if (!wp_due) begin
      wp_pass_r <= wp_pass_r + 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The choice as plain sets, against which the folded order is checked
  logic [CANDIDATES-1:0] read_set;
  logic [CANDIDATES-1:0] demand_pick_set;
  logic [CANDIDATES-1:0] bg_first_set;
  logic [CANDIDATES-1:0] bg_middle_set;
  logic [CANDIDATES-1:0] bg_last_set;
  logic [CANDIDATES-1:0] bg_pick_set;
  logic [CANDIDATES-1:0] pick_set;
  logic [AGE_W-1:0]      grant_wait;
  logic                  longer_seen;

  assign read_set        = demand_set & ~i_write_path;
  assign demand_pick_set = ((read_set != '0) && !(wp_any && wp_due)) ? read_set : wp_set;
  assign bg_first_set    = background_set & i_bg_first;
  assign bg_last_set     = background_set & i_bg_last & ~i_bg_first;
  assign bg_middle_set   = background_set & ~i_bg_first & ~i_bg_last;
  assign bg_pick_set     = (bg_first_set != '0)  ? bg_first_set
                         : (bg_middle_set != '0) ? bg_middle_set
                         :                         bg_last_set;
  assign pick_set        = take_background ? bg_pick_set : demand_pick_set;

  always_comb begin
    grant_wait  = '0;
    longer_seen = 1'b0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (o_grant[c]) begin
        grant_wait = wait_c[c];
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (pick_set[c] && wait_c[c] > grant_wait) begin
        longer_seen = 1'b1;
      end
    end
  end

  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant) && (o_valid == (o_grant != '0)));

  a_grant_eligible : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_eligible) == '0);

  // Background only when nothing else waits or its share is due
  a_class : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_background == (background_any && (!demand_any || bg_due)));

  // The grant lies in the set that the class rules pick
  a_pick_set : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~pick_set) == '0);

  // No candidate of that set has waited longer than the grant
  a_longest_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !longer_seen);

  a_bg_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_background |-> (o_grant & bg_first_set) != '0 || bg_first_set == '0);

  // Within demand a write-path command passes a waiting read only when due
  a_read_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!take_background && (read_set != '0) && !wp_due) |-> (o_grant & ~read_set) == '0);

  // A due write-path command is granted unless background takes its slot
  a_wp_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!take_background && wp_any && wp_due) |-> wp_granted);

  // At most SHARE-1 demand grants in a row while background stays eligible
  a_share : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (background_any && bg_due) |-> take_background);

  // Background takes no slot beyond its share while demand waits, eligible
  // or held
  a_bg_only_when_due : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take_background && demand_waiting) |-> bg_due);
`endif

endmodule
