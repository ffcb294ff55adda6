// ============================================================================
// mcc_hp_split.sv : AXI burst to line splitter
// ============================================================================

module mcc_hp_split
  import mcc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // New burst
    input logic                   i_start,
    input logic [HOST_ADDR_W-1:0] i_addr,
    input logic [            7:0] i_len,
    input logic [            2:0] i_size,
    input logic [            1:0] i_burst,

    // Current line taken
    input logic i_take,

    output logic                   o_active,
    output logic [LINE_ADDR_W-1:0] o_line_addr,
    output logic [LINE_ADDR_W-1:0] o_next_line,
    output logic [            8:0] o_beats,
    output logic                   o_last
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  logic                   active_r;
  logic [LINE_ADDR_W-1:0] line_r;
  logic [            8:0] remain_r;
  logic [            8:0] beats_r;
  logic [            2:0] size_r;
  logic [            1:0] burst_r;
  logic                   whole_r;
  logic [            4:0] wrap_lines_r;  // container lines minus one, wraps over a line

  logic [LINE_ADDR_W-1:0] next_line;
  logic [           10:0] container;
  logic                   start_whole;
  logic [            8:0] start_remain;
  logic [            8:0] next_remain;

  // Beats of a line that starts at offset, with remain beats left in the burst
  function automatic logic [8:0] line_beats(input logic [5:0] offset, input logic [2:0] size,
                                            input logic [8:0] remain, input logic whole);
    logic [6:0] to_end;
    to_end = (7'd64 >> size) - 7'(offset >> size);
    line_beats = (whole || remain <= 9'(to_end)) ? remain : 9'(to_end);
  endfunction

  // --------------------------------------------------------------------------
  // Beats of the current line
  // --------------------------------------------------------------------------

  // A fixed burst, or a wrap burst no larger than a line, stays in one line
  assign container    = (11'(i_len) + 11'd1) << i_size;
  assign start_whole  = (i_burst == BURST_FIXED) || (i_burst == BURST_WRAP && container <= 11'd64);
  assign start_remain = 9'(i_len) + 9'd1;
  assign next_remain  = remain_r - beats_r;

  always_comb begin
    next_line = line_r + 1'b1;
    if (burst_r == BURST_WRAP) begin
      next_line = (line_r & ~LINE_ADDR_W'(wrap_lines_r))
                | ((line_r + 1'b1) & LINE_ADDR_W'(wrap_lines_r));
    end
  end

  // --------------------------------------------------------------------------
  // Burst state
  // --------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
    end else if (i_take && o_last) begin
      active_r <= 1'b0;
    end
  end

  // The beats of the next line are registered, so the last-beat and ready
  // logic behind the splitter starts from flops
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      line_r       <= i_addr[HOST_ADDR_W-1:6];
      remain_r     <= start_remain;
      beats_r      <= line_beats(i_addr[5:0], i_size, start_remain, start_whole);
      size_r       <= i_size;
      burst_r      <= i_burst;
      whole_r      <= start_whole;
      wrap_lines_r <= (container > 11'd64) ? 5'((container >> 6) - 1'b1) : '0;
    end else if (i_take) begin
      line_r   <= next_line;
      remain_r <= next_remain;
      beats_r  <= line_beats('0, size_r, next_remain, whole_r);
    end
  end

  assign o_active    = active_r;
  assign o_line_addr = line_r;
  assign o_next_line = next_line;
  assign o_beats     = beats_r;
  assign o_last      = (beats_r == remain_r);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !active_r || (i_take && o_last));
  a_take_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> active_r);
  a_size_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_size <= 3'd6);
  a_wrap_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_burst == BURST_WRAP |-> i_len inside {8'd1, 8'd3, 8'd7, 8'd15});
  a_beats_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> beats_r != '0);
`endif

endmodule
