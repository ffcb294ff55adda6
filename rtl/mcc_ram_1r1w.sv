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

endmodule
