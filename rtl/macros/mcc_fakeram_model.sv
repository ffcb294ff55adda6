// ============================================================================
// mcc_fakeram_model.sv : simulation model of a single-port macro
// ============================================================================

module mcc_fakeram_model #(
  parameter int  WORDS  = 256,
  parameter int  BITS   = 32,
  localparam int ADDR_W = $clog2(WORDS)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [BITS-1:0]   wd_in,
  output logic [BITS-1:0]   rd_out
);

  logic [BITS-1:0] mem [WORDS];

  // Output is unknown after a write or an idle cycle, and an unknown control
  // spoils the whole array, so that a wrapper that relies on either shows X.
  always_ff @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if ((ce_in !== 1'b1) || $isunknown(we_in) || $isunknown(addr_in)) begin
        for (int word = 0; word < WORDS; word++) begin
          mem[word] <= 'x;
        end
        rd_out <= 'x;
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
