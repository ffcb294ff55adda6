// ============================================================================
// mcc_ma_select.sv : oldest-first choice with background share
// ============================================================================

module mcc_ma_select
  import mcc_pkg::*;
#(
  parameter int CANDIDATES = 9,
  parameter int SHARE      = 8
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  input  logic [CANDIDATES-1:0]               i_eligible,
  input  logic [CANDIDATES-1:0]               i_background,
  input  logic [CANDIDATES-1:0]               i_bg_first,
  input  logic [CANDIDATES-1:0]               i_bg_last,
  input  logic [CANDIDATES-1:0][AGE_W-1:0]    i_age,

  output logic                                o_valid,
  output logic [CANDIDATES-1:0]               o_grant,
  output logic                                o_bg_slot
);

  localparam int SHARE_W = $clog2(SHARE);

  // ==========================================================================
  // Pairwise age order
  // ==========================================================================

  // beats[a][b]: candidate a wins against b. Equal ages go to the lower index.
  logic [CANDIDATES-1:0][CANDIDATES-1:0] beats;

  always_comb begin
    for (int a = 0; a < CANDIDATES; a++) begin
      for (int b = 0; b < CANDIDATES; b++) begin
        logic [AGE_W-1:0] diff;
        diff = i_age[b] - i_age[a];
        if (a == b) begin
          beats[a][b] = 1'b0;
        end else if (diff == '0) begin
          beats[a][b] = (a < b);
        end else begin
          beats[a][b] = !diff[AGE_W-1];
        end
      end
    end
  end

  function automatic logic [CANDIDATES-1:0] oldest(input logic [CANDIDATES-1:0] set,
                                                   input logic [CANDIDATES-1:0][CANDIDATES-1:0] win);
    logic [CANDIDATES-1:0] best;
    logic                  found;
    for (int a = 0; a < CANDIDATES; a++) begin
      best[a] = set[a];
      for (int b = 0; b < CANDIDATES; b++) begin
        if (set[b] && win[b][a]) begin
          best[a] = 1'b0;
        end
      end
    end
    // Ages spread over more than half the stamp range can form a cycle with
    // no winner; the lowest eligible index is taken then.
    if (best == '0) begin
      best = set;
    end
    oldest = '0;
    found  = 1'b0;
    for (int a = 0; a < CANDIDATES; a++) begin
      if (best[a] && !found) begin
        oldest[a] = 1'b1;
        found     = 1'b1;
      end
    end
  endfunction

  // ==========================================================================
  // Class choice
  // ==========================================================================

  logic [CANDIDATES-1:0] demand_set;
  logic [CANDIDATES-1:0] background_set;
  logic [CANDIDATES-1:0] bg_first_set;
  logic [CANDIDATES-1:0] bg_middle_set;
  logic [CANDIDATES-1:0] bg_last_set;
  logic [CANDIDATES-1:0] bg_pick_set;
  logic                  demand_any;
  logic                  background_any;
  logic                  take_background;
  logic [SHARE_W-1:0]    share_r;

  assign demand_set      = i_eligible & ~i_background;
  assign background_set  = i_eligible & i_background;
  assign demand_any      = |demand_set;
  assign background_any  = |background_set;
  assign take_background = background_any && (!demand_any || share_r == SHARE_W'(SHARE - 1));

  // Within the background class prefetch fills go first and scrub last.
  // Prefetch fills need about one slot in nine under streams, nearly all of
  // the background share, and scrub has no deadline.
  assign bg_first_set  = background_set & i_bg_first;
  assign bg_last_set   = background_set & i_bg_last & ~i_bg_first;
  assign bg_middle_set = background_set & ~i_bg_first & ~i_bg_last;
  assign bg_pick_set   = (bg_first_set != '0)  ? bg_first_set
                       : (bg_middle_set != '0) ? bg_middle_set
                       :                         bg_last_set;

  assign o_valid            = demand_any || background_any;
  assign o_grant            = take_background ? oldest(bg_pick_set, beats) : oldest(demand_set, beats);
  assign o_bg_slot          = take_background && demand_any;

  // Demand grants counted only while background waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r <= '0;
    end else if (take_background) begin
      share_r <= '0;
    end else if (demand_any && background_any && share_r != SHARE_W'(SHARE - 1)) begin
      share_r <= share_r + 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grant) && (o_valid == (o_grant != '0)));

  a_grant_eligible : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_grant & ~i_eligible) == '0);

  a_bg_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_background |-> (o_grant & bg_first_set) != '0 || bg_first_set == '0);

  // At most SHARE-1 demand grants in a row while background stays eligible
  a_share : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (background_any && share_r == SHARE_W'(SHARE - 1)) |-> take_background);

  a_bg_only_when_due : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take_background && demand_any) |-> share_r == SHARE_W'(SHARE - 1));
`endif

endmodule
