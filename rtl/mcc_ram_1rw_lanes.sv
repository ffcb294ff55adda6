// ============================================================================
// mcc_ram_1rw_lanes.sv : single-port RAM wrapper with write lanes
// ============================================================================

module mcc_ram_1rw_lanes #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 512,
  parameter int LANES = 8,
  localparam int ADDR_W = $clog2(DEPTH),
  localparam int LANE_W = WIDTH / LANES
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [LANES-1:0]  i_wlane,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // A write changes the lanes set in i_wlane. Mapped arrays use register file
  // macros, whose write mask takes the lanes, so no read-modify-write is needed.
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
      .SINGLE_PORT (1'b1),
      .LANES       (LANES)
    ) u_array (
      .i_clk   (i_clk),
      .i_we    (i_en && i_we),
      .i_wlane (i_wlane),
      .i_waddr (i_addr),
      .i_wdata (i_wdata),
      .i_re    (i_en && !i_we),
      .i_raddr (i_addr),
      .o_rdata (o_rdata)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (i_wlane[lane]) begin
              mem[i_addr][lane*LANE_W+:LANE_W] <= i_wdata[lane*LANE_W+:LANE_W];
            end
          end
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
