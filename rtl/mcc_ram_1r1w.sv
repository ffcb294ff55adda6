// ============================================================================
// mcc_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module mcc_ram_1r1w #(
  parameter int DEPTH = 128,
  parameter int WIDTH = 512,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // Read data one cycle after i_re; a read of the address written in the
  // same cycle returns the old contents
  // Synthesis and layout map arrays over 4,096 bits to PDK macros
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
      .SINGLE_PORT (1'b0)
    ) u_array (
      .i_clk   (i_clk),
      .i_we    (i_we),
      .i_wlane (1'b1),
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
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
