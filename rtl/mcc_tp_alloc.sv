// ============================================================================
// mcc_tp_alloc.sv : free-slot encoder and write cap
// ============================================================================

module mcc_tp_alloc
  import mcc_tp_pkg::*;
#(
    parameter int TRACKERS  = 128,
    parameter int WRITE_CAP = TRACKERS * 3 / 4,
    localparam int HSLOT_W  = $clog2(TRACKERS),
    localparam int CNT_W    = $clog2(TRACKERS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TRACKERS-1:0] i_busy,
    input logic                i_alloc,
    input logic                i_alloc_write,
    input logic [TRACKERS-1:0] i_release,
    input logic [TRACKERS-1:0] i_release_write,
    input logic [TRACKERS-1:0] i_write_ahead,    // write before its group next cycle

    output logic               o_free_any,
    output logic               o_write_ok,
    output logic               o_write_closed,   // no write can reach a group
    output logic [HSLOT_W-1:0] o_free_slot
);

  logic [CNT_W-1:0] writes_r;
  logic [CNT_W-1:0] writes_freed;

  // --------------------------------------------------------------------------
  // Free slot, lowest index first
  // --------------------------------------------------------------------------

  if (TRACKERS > FIRST_W) begin : g_width_check
    $error("the encoder is narrower than the slot table");
  end

  logic [TRACKERS-1:0] free_vec;

  // Upper index bits are zero for vectors narrower than the encoder
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FIRST_IDX:0] free_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // Inverted before widening, so the padding stays clear
  assign free_vec = ~i_busy;
  assign free_first = first_one(FIRST_W'(free_vec));
  assign o_free_slot = HSLOT_W'(free_first[FIRST_IDX-1:0]);

  // --------------------------------------------------------------------------
  // Free flag for the host ready
  // --------------------------------------------------------------------------

  // The flag is a register, so the host port's AR and AW ready do not pass
  // through the 128-slot OR. It is set for the next cycle when a slot is
  // released, or when one stays free after this cycle's allocation.
  function automatic logic [1:0] free_count_tree(input logic [TRACKERS-1:0] vec);
    logic [TRACKERS-1:0] any_free;
    logic [TRACKERS-1:0] two_free;
    int                  width;
    any_free = vec;
    two_free = '0;
    width    = TRACKERS;
    while (width > 1) begin
      for (int i = 0; i < width / 2; i++) begin
        two_free[i] = two_free[2*i] || two_free[2*i+1] || (any_free[2*i] && any_free[2*i+1]);
        any_free[i] = any_free[2*i] || any_free[2*i+1];
      end
      if (width % 2 == 1) begin
        two_free[width/2] = two_free[width-1];
        any_free[width/2] = any_free[width-1];
      end
      width = (width + 1) / 2;
    end
    free_count_tree = {two_free[0], any_free[0]};
  endfunction

  logic [1:0] free_tree;
  logic       free_any_r;
  logic       free_any_nxt;

  assign free_tree    = free_count_tree(free_vec);
  assign free_any_nxt = (i_alloc ? free_tree[1] : free_tree[0]) || (i_release != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_any_r <= 1'b1;
    end else begin
      free_any_r <= free_any_nxt;
    end
  end

  assign o_free_any = free_any_r;

  // --------------------------------------------------------------------------
  // Write slots in use
  // --------------------------------------------------------------------------

  // The released writes are counted over two cycles, in groups of REL_GROUP
  // slots and then across the groups, so the count leaves the slot flags in
  // a register. writes_r then still holds the writes released in the cycle
  // before, and rel_any_r shows that at least one is in flight. With writes_r
  // at most WRITE_CAP, the true count is below the cap exactly when writes_r
  // is or a release is in flight.
  localparam int REL_GROUP  = 16;
  localparam int REL_GROUPS = (TRACKERS + REL_GROUP - 1) / REL_GROUP;
  localparam int REL_PAD    = REL_GROUPS * REL_GROUP;
  localparam int GRP_CNT_W  = $clog2(REL_GROUP + 1);

  logic [   REL_PAD-1:0]                rel_write_vec;
  logic [REL_GROUPS-1:0][GRP_CNT_W-1:0] rel_part_nxt;
  logic [REL_GROUPS-1:0][GRP_CNT_W-1:0] rel_part_r;
  logic                                 rel_any_nxt;
  logic                                 rel_any_r;

  assign rel_write_vec = REL_PAD'(i_release & i_release_write);
  assign rel_any_nxt   = (rel_write_vec != '0);

  always_comb begin
    for (int g = 0; g < REL_GROUPS; g++) begin
      rel_part_nxt[g] = '0;
      for (int k = 0; k < REL_GROUP; k++) begin
        rel_part_nxt[g] = rel_part_nxt[g] + GRP_CNT_W'(rel_write_vec[g*REL_GROUP+k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_part_r <= '0;
      rel_any_r  <= 1'b0;
    end else begin
      rel_part_r <= rel_part_nxt;
      rel_any_r  <= rel_any_nxt;
    end
  end

  always_comb begin
    writes_freed = '0;
    for (int g = 0; g < REL_GROUPS; g++) begin
      writes_freed = writes_freed + CNT_W'(rel_part_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_r <= '0;
    end else begin
      writes_r <= writes_r + CNT_W'(i_alloc && i_alloc_write) - writes_freed;
    end
  end

  assign o_write_ok = (writes_r < CNT_W'(WRITE_CAP)) || rel_any_r;

  // --------------------------------------------------------------------------
  // No write can follow
  // --------------------------------------------------------------------------

  // A write allocated this cycle is ahead of its group from the next cycle,
  // so it is counted here. At the cap no write is allocated, so with no write
  // ahead no result can join an open group until a slot is released. A write
  // release in flight means the true count is already below the cap.
  logic ahead_r;
  logic ahead_nxt;

  assign ahead_nxt = (i_write_ahead != '0) || (i_alloc && i_alloc_write);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= 1'b1;
    end else begin
      ahead_r <= ahead_nxt;
    end
  end

  assign o_write_closed = !ahead_r && !rel_any_r && (writes_r == CNT_W'(WRITE_CAP));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_free_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_any == free_first[FIRST_IDX]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc |-> o_free_any && !i_busy[o_free_slot]);
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~i_busy) == '0);
  a_write_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writes_r <= CNT_W'(WRITE_CAP));
  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    writes_r == CNT_W'($countones(i_busy & i_release_write)) + writes_freed);
  a_write_ok_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write_ok == ($countones(i_busy & i_release_write) < WRITE_CAP));
  a_release_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_any_r == (writes_freed != '0));
  a_write_cap_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc && i_alloc_write |-> o_write_ok);
  a_closed_no_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write_closed |-> !(i_alloc && i_alloc_write) && i_write_ahead == '0);
`endif

endmodule
