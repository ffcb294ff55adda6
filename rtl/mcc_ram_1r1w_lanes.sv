// ============================================================================
// mcc_ram_1r1w_lanes.sv : one-read one-write RAM wrapper with write lanes
// ============================================================================

module mcc_ram_1r1w_lanes #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 512,
  parameter int LANES = 8,
  localparam int ADDR_W = $clog2(DEPTH),
  localparam int LANE_W = WIDTH / LANES
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [LANES-1:0]  i_wlane,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // A write changes the lanes set in i_wlane. Read data follows one cycle
  // after i_re, and a read of the word written in the same cycle returns the
  // old contents.
`ifdef MCC_RAM_MACROS
  localparam bit MAPPED = (DEPTH * WIDTH > 4096);
`else
  localparam bit MAPPED = 1'b0;
`endif

  if (MAPPED) begin : g_macro
`ifdef MCC_RAM_MACROS
    mcc_ram_macro_array #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .SINGLE_PORT (1'b0),
      .LANES       (LANES)
    ) u_array (
      .i_clk   (i_clk),
      .i_we    (i_we),
      .i_wlane (i_wlane),
      .i_waddr (i_waddr),
      .i_wdata (i_wdata),
      .i_re    (i_re),
      .i_raddr (i_raddr),
      .o_rdata (o_rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_wlane[lane]) begin
            mem[i_waddr][lane*LANE_W+:LANE_W] <= i_wdata[lane*LANE_W+:LANE_W];
          end
        end
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
