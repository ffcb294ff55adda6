// ============================================================================
// mcc_dc_mshr_hold.sv : held misses in order, head kept in registers
// ============================================================================

module mcc_dc_mshr_hold
  import mcc_pkg::*;
#(
  parameter  int ENTRIES = 134,
  localparam int ID_W    = $clog2(ENTRIES),
  localparam int CNT_W   = $clog2(ENTRIES + 1)
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_clear,
  input  logic [AGE_W-1:0]              i_now,

  // Allocation, held when i_alloc_hold
  input  logic                          i_alloc,
  input  logic                          i_alloc_hold,
  input  logic [ID_W-1:0]               i_alloc_id,
  input  logic [SEG_W-1:0]              i_alloc_seg,
  input  logic [AGE_W-1:0]              i_alloc_age,

  // Segment and age of each entry, ages kept as the entries keep them
  input  logic [ENTRIES-1:0][SEG_W-1:0] i_seg,
  input  logic [ENTRIES-1:0][AGE_W-1:0] i_age,

  // Held misses, oldest first
  output logic                          o_hold_valid,
  output logic [ID_W-1:0]               o_hold_id,
  output logic [SEG_W-1:0]              o_hold_seg,
  output logic [AGE_W-1:0]              o_hold_age,
  input  logic                          i_hold_take
);

  // Arrays are written and read only through this decode, so that an id past
  // the last entry selects nothing. ENTRIES need not be a power of two.
  function automatic logic [ENTRIES-1:0] id_hot(input logic [ID_W-1:0] id);
    for (int m = 0; m < ENTRIES; m++) begin
      id_hot[m] = (id == ID_W'(m));
    end
  endfunction

  // Next place of a queue of ENTRIES ids
  function automatic logic [ID_W-1:0] hold_next(input logic [ID_W-1:0] ptr);
    hold_next = (32'(ptr) == ENTRIES - 1) ? '0 : ptr + ID_W'(1);
  endfunction

  // An entry is queued once when it is held and leaves only through i_hold_take,
  // so the queue never holds more than ENTRIES ids
  logic [ENTRIES-1:0][ID_W-1:0] hold_q_r;
  logic [ID_W-1:0]              hold_rd_r;
  logic [ID_W-1:0]              hold_wr_r;
  logic [CNT_W-1:0]             hold_count_r;
  logic                         hold_push;

  // The queue head is kept in registers, so that the held lookup starts from
  // flops. The entry behind the head is read a cycle ahead for a take.
  logic [ENTRIES-1:0] hold_second_hot;
  logic [ID_W-1:0]    hold_second_id;
  logic [ENTRIES-1:0] hold_second_id_hot;
  logic [SEG_W-1:0]   hold_second_seg;
  logic [AGE_W-1:0]   hold_second_age;
  logic               hold_head_new;
  logic [ID_W-1:0]    hold_id_r;
  logic [ID_W-1:0]    hold_id_nxt;
  logic [SEG_W-1:0]   hold_seg_r;
  logic [SEG_W-1:0]   hold_seg_nxt;
  logic [AGE_W-1:0]   hold_age_r;
  logic [AGE_W-1:0]   hold_age_nxt;

  assign hold_push    = i_alloc && i_alloc_hold;
  assign o_hold_valid = (hold_count_r != '0);
  assign o_hold_id    = hold_id_r;
  assign o_hold_seg   = hold_seg_r;
  assign o_hold_age   = hold_age_r;

  always_comb begin
    hold_second_hot = id_hot(hold_next(hold_rd_r));
    hold_second_id  = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      hold_second_id |= hold_q_r[m] & {ID_W{hold_second_hot[m]}};
    end
    hold_second_id_hot = id_hot(hold_second_id);
    hold_second_seg    = '0;
    hold_second_age    = '0;
    for (int m = 0; m < ENTRIES; m++) begin
      hold_second_seg |= i_seg[m] & {SEG_W{hold_second_id_hot[m]}};
      hold_second_age |= i_age[m] & {AGE_W{hold_second_id_hot[m]}};
    end
  end

  // A push becomes the head when the queue is empty or its one entry leaves
  assign hold_head_new = (hold_count_r == '0)
                       || (i_hold_take && hold_count_r == CNT_W'(1));

  always_comb begin
    hold_id_nxt  = hold_id_r;
    hold_seg_nxt = hold_seg_r;
    hold_age_nxt = age_keep(i_now, hold_age_r);
    if (hold_push && hold_head_new) begin
      hold_id_nxt  = i_alloc_id;
      hold_seg_nxt = i_alloc_seg;
      hold_age_nxt = i_alloc_age;
    end else if (i_hold_take) begin
      hold_id_nxt  = hold_second_id;
      hold_seg_nxt = hold_second_seg;
      hold_age_nxt = age_keep(i_now, hold_second_age);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_id_r  <= '0;
      hold_seg_r <= '0;
      hold_age_r <= '0;
    end else begin
      hold_id_r  <= hold_id_nxt;
      hold_seg_r <= hold_seg_nxt;
      hold_age_r <= hold_age_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      hold_rd_r    <= '0;
      hold_wr_r    <= '0;
      hold_count_r <= '0;
    end else begin
      if (hold_push) begin
        hold_wr_r <= hold_next(hold_wr_r);
      end
      if (i_hold_take) begin
        hold_rd_r <= hold_next(hold_rd_r);
      end
      hold_count_r <= hold_count_r + CNT_W'(hold_push) - CNT_W'(i_hold_take);
    end
  end

  logic [ENTRIES-1:0] hold_wr_hot;

  assign hold_wr_hot = id_hot(hold_wr_r);

  always_ff @(posedge i_clk) begin
    for (int m = 0; m < ENTRIES; m++) begin
      if (hold_push && hold_wr_hot[m]) begin
        hold_q_r[m] <= i_alloc_id;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_hold_room : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    hold_push |-> 32'(hold_count_r) < ENTRIES || i_hold_take);
  a_hold_head : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_hold_valid |-> hold_id_r == hold_q_r[hold_rd_r] && hold_seg_r == i_seg[hold_id_r]
                     && hold_age_r == i_age[hold_id_r]);
`endif

endmodule
