// ============================================================================
// tb_ram_map.sv : RAM wrappers against a reference array
// ============================================================================

module tb_ram_map;

  localparam int SHAPES = 11;

  logic clk = 1'b0;
  logic [SHAPES-1:0] done;
  int                errors [SHAPES];

  always #5 clk = !clk;

  // Shapes of the design, and depth and width tiling of each macro family
  ram_map_check #(.DEPTH (256), .WIDTH (256),  .SINGLE_PORT (1'b1)) u_1rw_256x256  (.i_clk (clk), .o_done (done[0]), .o_errors (errors[0]));
  ram_map_check #(.DEPTH (256), .WIDTH (21),   .SINGLE_PORT (1'b1)) u_1rw_256x21   (.i_clk (clk), .o_done (done[1]), .o_errors (errors[1]));
  ram_map_check #(.DEPTH (32),  .WIDTH (512),  .SINGLE_PORT (1'b1)) u_1rw_32x512   (.i_clk (clk), .o_done (done[2]), .o_errors (errors[2]));
  ram_map_check #(.DEPTH (512), .WIDTH (100),  .SINGLE_PORT (1'b1)) u_1rw_512x100  (.i_clk (clk), .o_done (done[3]), .o_errors (errors[3]));
  ram_map_check #(.DEPTH (256), .WIDTH (42),   .SINGLE_PORT (1'b0)) u_1r1w_256x42  (.i_clk (clk), .o_done (done[4]), .o_errors (errors[4]));
  ram_map_check #(.DEPTH (32),  .WIDTH (576),  .SINGLE_PORT (1'b0)) u_1r1w_32x576  (.i_clk (clk), .o_done (done[5]), .o_errors (errors[5]));
  ram_map_check #(.DEPTH (128), .WIDTH (2192), .SINGLE_PORT (1'b0)) u_1r1w_128x2192 (.i_clk (clk), .o_done (done[6]), .o_errors (errors[6]));

  // Write lanes: byte lanes on a line, word lanes, and a lane split across macro columns
  ram_map_check #(.DEPTH (64),  .WIDTH (512),  .SINGLE_PORT (1'b1), .LANES (64)) u_1rw_64x512_bytes  (.i_clk (clk), .o_done (done[7]), .o_errors (errors[7]));
  ram_map_check #(.DEPTH (128), .WIDTH (256),  .SINGLE_PORT (1'b0), .LANES (4))  u_1r1w_128x256_words (.i_clk (clk), .o_done (done[8]), .o_errors (errors[8]));
  ram_map_check #(.DEPTH (96),  .WIDTH (120),  .SINGLE_PORT (1'b1), .LANES (3))  u_1rw_96x120_lanes   (.i_clk (clk), .o_done (done[9]), .o_errors (errors[9]));

  // Tags of the layout build, below the size limit but mapped by FORCE_MACRO
  ram_map_check #(.DEPTH (64),  .WIDTH (23),   .SINGLE_PORT (1'b1), .FORCE_MACRO (1'b1)) u_1rw_64x23 (.i_clk (clk), .o_done (done[10]), .o_errors (errors[10]));

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[shape]) begin
      total += errors[shape];
    end
    if (total != 0) begin
      $fatal(1, "tb_ram_map: %0d mismatches", total);
    end
    $display("tb_ram_map: PASS");
    $finish;
  end

endmodule
