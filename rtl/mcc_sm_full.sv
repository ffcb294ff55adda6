// ============================================================================
// mcc_sm_full.sv : segments where a write recompaction made no room
// ============================================================================

module mcc_sm_full
  import mcc_pkg::*;
#(
  parameter int ENTRIES = 8,
  localparam int IDX_W  = $clog2(ENTRIES)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_clear,

  // Write recompaction that made no room
  input  logic             i_add,
  input  logic [SEG_W-1:0] i_add_seg,

  // Descriptor update that left holes in its segment
  input  logic             i_hole,
  input  logic [SEG_W-1:0] i_hole_seg,

  output logic             o_unpark
);

  // ==========================================================================
  // Hole events
  // ==========================================================================

  // Events are registered before the compare. A late event can only cause a
  // spurious retry, because a segment is added before its recompaction
  // installs the descriptor and later updates of it wait for that install.
  logic             hole_r;
  logic [SEG_W-1:0] hole_seg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hole_r <= 1'b0;
    end else begin
      hole_r <= i_hole;
    end
  end

  always_ff @(posedge i_clk) begin
    hole_seg_r <= i_hole_seg;
  end

  // ==========================================================================
  // List
  // ==========================================================================

  logic [ENTRIES-1:0] valid_r;
  logic [SEG_W-1:0]   seg_r [ENTRIES];
  logic               overflow_r;

  logic [ENTRIES-1:0] hit;
  logic               fire;
  logic [ENTRIES-1:0] left;
  logic               present;
  logic               room;
  logic [IDX_W-1:0]   add_idx;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hit[e] = hole_r && valid_r[e] && (seg_r[e] == hole_seg_r);
    end
  end

  // Past an overflow any update that leaves holes retries every parked
  // write, and each write that still does not fit adds its segment again.
  assign fire = (hit != '0) || (hole_r && overflow_r);
  assign left = (hole_r && overflow_r) ? '0 : (valid_r & ~hit);

  always_comb begin
    present = 1'b0;
    room    = 1'b0;
    add_idx = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (left[e] && seg_r[e] == i_add_seg) begin
        present = 1'b1;
      end
      if (!left[e]) begin
        room    = 1'b1;
        add_idx = IDX_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r    <= '0;
      overflow_r <= 1'b0;
      o_unpark   <= 1'b0;
    end else begin
      o_unpark <= fire;
      valid_r  <= left;
      if (hole_r && overflow_r) begin
        overflow_r <= 1'b0;
      end

      if (i_add && !present) begin
        if (room) begin
          valid_r[add_idx] <= 1'b1;
        end else begin
          overflow_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_add && !present && room) begin
      seg_r[add_idx] <= i_add_seg;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar e = 0; e < ENTRIES; e++) begin : g_unique
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      a_unique : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        !(valid_r[e] && valid_r[f] && seg_r[e] == seg_r[f]));
    end
  end

  // Hole in a listed segment
  a_hole_unparks : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hit != '0 |=> o_unpark);

  a_hole_clears : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hit != '0 && !(i_add && i_add_seg == hole_seg_r)
    |=> (valid_r & hit_mask($past(hole_seg_r))) == '0);

  // Added segment listed or covered by the overflow
  a_add_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_add |=> overflow_r || ((valid_r & hit_mask($past(i_add_seg))) != '0));

  function automatic logic [ENTRIES-1:0] hit_mask(input logic [SEG_W-1:0] seg);
    for (int e = 0; e < ENTRIES; e++) begin
      hit_mask[e] = (seg_r[e] == seg);
    end
  endfunction
`endif

endmodule
