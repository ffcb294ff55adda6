// ============================================================================
// mcc_tp_bc_open.sv : burst check open write group
// ============================================================================

module mcc_tp_bc_open
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter int TRACKERS = 128,
    localparam int ENTRIES = TRACKERS + RESERVED_SLOTS,
    localparam int ENT_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Result taken this cycle
    input logic                             i_take,
    input logic                             i_write,
    input logic                             i_scrub,
    input logic                             i_read,
    input logic                             i_closed,  // no write can follow
    input logic          [BURST_ADDR_W-1:0] i_burst,
    input logic          [       ENT_W-1:0] i_entry,
    input logic          [    GRANULES-1:0] i_own,
    input group_member_t                    i_member,

    // Masks of the result taken last cycle
    input logic [GRANULES-1:0] i_live,
    input logic [GRANULES-1:0] i_poison,

    // Group updates
    output logic                     o_join,
    output logic                     o_new,
    output logic      [GRANULES-1:0] o_join_mask,
    output logic                     o_seal,
    output logic                     o_valid,
    output logic      [   ENT_W-1:0] o_lead,
    output grp_body_t                o_body
);

  localparam int IDLE_SEAL = 8;
  localparam int IDLE_W = $clog2(IDLE_SEAL);
  localparam int MEMBER_W = $bits(group_member_t);

  logic                                  og_valid_r;
  logic                                  og_full_r;
  logic                                  og_scrub_r;
  logic                                  og_upd_r;
  logic [       ENT_W-1:0]               og_lead_r;
  logic [BURST_ADDR_W-1:0]               og_burst_r;
  logic [    GRANULES-1:0]               og_mask_r;
  logic [             3:0]               og_count_r;
  logic [   GROUP_MAX-1:0][MEMBER_W-1:0] og_member_r;
  logic [    GRANULES-1:0]               og_live_r;
  logic [    GRANULES-1:0]               og_poison_r;
  logic [      IDLE_W-1:0]               og_idle_r;

  logic                                  join_group;
  logic                                  new_group;
  logic [    GRANULES-1:0]               join_mask;
  logic                                  join_full;
  logic                                  new_full;
  logic                                  seal_other;
  logic                                  seal_open;
  logic [    GRANULES-1:0]               og_live;
  logic [    GRANULES-1:0]               og_poison;

  // ==========================================================================
  // Join, start and seal
  // ==========================================================================

  // A full group is sealed in the next cycle, once its last result's masks
  // have arrived, so at most one group is sealed per cycle
  assign join_group = i_write && og_valid_r && !og_full_r && (og_burst_r == i_burst);
  assign new_group = (i_write && !join_group) || i_scrub;
  assign join_mask = og_mask_r | i_own;
  assign join_full = (join_mask == '1) || (og_count_r == 4'(GROUP_MAX - 1));
  assign new_full = i_scrub || (i_own == '1);

  // Seal the open group on another write or scrub, on a read of its own
  // burst, or after a spell without members. Reads of other bursts pass it,
  // because the host interleaves them with writes and would split every group.
  // When every write slot is in use and none can reach a group, no member can
  // follow, so the group is sealed at once instead of after the idle spell.
  assign seal_other = i_take && !join_group
                   && (i_write || i_scrub || (i_read && i_burst == og_burst_r));
  assign seal_open  = og_valid_r
                   && (seal_other || og_full_r
                    || (!join_group && (i_closed || og_idle_r == IDLE_W'(IDLE_SEAL - 1))));

  // ==========================================================================
  // Group masks, with the last member's result applied
  // ==========================================================================

  assign og_live = og_upd_r ? (i_live & ~og_mask_r) : og_live_r;
  assign og_poison = og_upd_r ? (i_poison & ~og_mask_r) : og_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      og_upd_r <= 1'b0;
    end else begin
      og_upd_r <= join_group || new_group;
    end
  end

  // ==========================================================================
  // Group registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      og_valid_r <= 1'b0;
      og_full_r  <= 1'b0;
      og_idle_r  <= '0;
    end else begin
      if (seal_open) begin
        og_valid_r <= 1'b0;
        og_full_r  <= 1'b0;
      end
      if (join_group) begin
        og_full_r <= join_full;
      end
      if (join_group || new_group) begin
        og_idle_r <= '0;
      end else if (og_valid_r) begin
        og_idle_r <= og_idle_r + 1'b1;
      end
      if (new_group) begin
        og_valid_r <= 1'b1;
        og_full_r  <= new_full;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    og_live_r   <= og_live;
    og_poison_r <= og_poison;
    if (new_group) begin
      og_lead_r   <= i_entry;
      og_burst_r  <= i_burst;
      og_scrub_r  <= i_scrub;
      og_mask_r   <= i_scrub ? '0 : i_own;
      og_count_r  <= i_scrub ? 4'd0 : 4'd1;
      og_member_r <= '0;
      if (!i_scrub) begin
        og_member_r[0] <= MEMBER_W'(i_member);
      end
    end else if (join_group) begin
      og_mask_r                    <= join_mask;
      og_count_r                   <= og_count_r + 1'b1;
      og_member_r[og_count_r[2:0]] <= MEMBER_W'(i_member);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    o_body           = '0;
    o_body.count     = og_count_r;
    o_body.member    = og_member_r;
    o_body.live      = og_live;
    o_body.poison    = og_poison;
    o_body.need_read = og_scrub_r || (og_live != '0);
  end

  assign o_join      = join_group;
  assign o_new       = new_group;
  assign o_join_mask = join_mask;
  assign o_seal      = seal_open;
  assign o_valid     = og_valid_r;
  assign o_lead      = og_lead_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_join_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    join_group |-> !new_group && og_count_r < 4'(GROUP_MAX));
  a_new_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_scrub));
  a_closed_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_closed |-> !i_write);
`endif

endmodule
