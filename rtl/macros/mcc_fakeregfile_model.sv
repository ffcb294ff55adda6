// ============================================================================
// mcc_fakeregfile_model.sv : simulation model of a 1R1W macro
// ============================================================================

module mcc_fakeregfile_model #(
  parameter int  WORDS  = 64,
  parameter int  BITS   = 64,
  localparam int ADDR_W = $clog2(WORDS)
) (
  input  logic              wclk,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [BITS-1:0]   wdata_in,
  input  logic [BITS-1:0]   wmask_in,
  input  logic              rclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [BITS-1:0]   rdata_out
);

  logic [BITS-1:0] mem [WORDS];

  // Write
  always_ff @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if ((wen_in !== 1'b1) || $isunknown(waddr_in)) begin
        for (int word = 0; word < WORDS; word++) begin
          mem[word] <= 'x;
        end
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

  // A read on the edge of a write to the same word returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
