// ============================================================================
// mcc_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

module mcc_ram_1rw #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 256,
  /* verilator lint_off UNUSEDPARAM */
  parameter bit FORCE_MACRO = 1'b0,  // macros whatever the size
  /* verilator lint_on UNUSEDPARAM */
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Synthesis and layout map arrays over 4,096 bits to PDK macros
`ifdef MCC_RAM_MACROS
  localparam bit MAPPED = FORCE_MACRO || (DEPTH * WIDTH > 4096);
`else
  localparam bit MAPPED = 1'b0;
`endif

  if (MAPPED) begin : g_macro
`ifdef MCC_RAM_MACROS
    mcc_ram_macro_array #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .SINGLE_PORT (1'b1)
    ) u_array (
      .i_clk   (i_clk),
      .i_we    (i_en && i_we),
      .i_wlane (1'b1),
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
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
