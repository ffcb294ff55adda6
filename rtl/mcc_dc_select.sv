// ============================================================================
// mcc_dc_select.sv : descriptor cache way match and descriptor select
// ============================================================================

module mcc_dc_select
  import mcc_pkg::*;
#(
  parameter int  SET_W  = 8,
  localparam int TAG_W  = SEG_W - SET_W,
  localparam int HALF_W = DESC_W / 2,
  localparam int WAY_W  = $clog2(DESC_WAYS)
) (
  // Tag and data read at lookup, and the set's valid flops
  input  logic [DESC_WAYS-1:0][TAG_W-1:0]  i_tag_rd,
  input  logic [DESC_WAYS-1:0][HALF_W-1:0] i_data_lo,
  input  logic [DESC_WAYS-1:0][HALF_W-1:0] i_data_hi,
  input  logic [DESC_WAYS-1:0]             i_valid,
  input  logic [TAG_W-1:0]                 i_tag,

  // Way of a flush lookup, update-stage and write-buffer copies
  input  logic                             i_flush,
  input  logic [WAY_W-1:0]                 i_flush_way,
  input  logic                             i_fwd,
  input  desc_t                            i_fwd_desc,
  input  logic                             i_wb_hit,
  input  desc_t                            i_wb_desc,

  // Read answered from its fill, which took the RAM port instead of a read
  input  logic                             i_fill,
  input  logic [WAY_W-1:0]                 i_fill_way,
  input  desc_t                            i_fill_desc,

  // Hit and the current descriptor
  output logic [DESC_WAYS-1:0]             o_way_match,
  output logic                             o_hit,
  output logic [WAY_W-1:0]                 o_hit_way,
  output logic [WAY_W-1:0]                 o_way_sel,
  output logic [TAG_W-1:0]                 o_sel_tag,
  output desc_t                            o_desc,

  // Victim contents for its write-back
  input  logic [WAY_W-1:0]                 i_victim,
  output logic [TAG_W-1:0]                 o_victim_tag,
  output desc_t                            o_victim_desc
);

  function automatic logic [WAY_W-1:0] first_way(input logic [DESC_WAYS-1:0] mask);
    first_way = '0;
    for (int w = DESC_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        first_way = WAY_W'(w);
      end
    end
  endfunction

  // The RAM outputs are stale after a fill, so the filled way is the match
  always_comb begin
    for (int w = 0; w < DESC_WAYS; w++) begin
      o_way_match[w] = (i_valid[w] && !i_fill && (i_tag_rd[w] == i_tag))
                     || (i_fill && i_fill_way == WAY_W'(w));
    end
  end

  assign o_hit     = (o_way_match != '0);
  assign o_hit_way = first_way(o_way_match);
  assign o_way_sel = i_flush ? i_flush_way : o_hit_way;
  assign o_sel_tag = i_tag_rd[o_way_sel];

  // The way's data is chosen one-hot, since at most one way matches
  // (a_one_way_per_segment); with no match the first way is read, as o_way_sel does
  logic [DESC_WAYS-1:0] way_hot;
  desc_t                way_desc;

  assign way_hot = i_flush ? (DESC_WAYS'(1) << i_flush_way)
                 : (o_hit ? o_way_match : DESC_WAYS'(1));

  always_comb begin
    way_desc = '0;
    for (int w = 0; w < DESC_WAYS; w++) begin
      if (way_hot[w]) begin
        way_desc = way_desc | desc_t'({i_data_hi[w], i_data_lo[w]});
      end
    end
  end

  always_comb begin
    if (i_fwd) begin
      o_desc = i_fwd_desc;
    end else if (i_wb_hit || i_fill) begin
      o_desc = i_fill ? i_fill_desc : i_wb_desc;
    end else begin
      o_desc = way_desc;
    end
  end

  assign o_victim_tag  = i_tag_rd[i_victim];
  assign o_victim_desc = desc_t'({i_data_hi[i_victim], i_data_lo[i_victim]});

endmodule
