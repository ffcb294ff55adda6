// ============================================================================
// tb_chunk_conservation.sv : random run of the chunk conservation harness
// ============================================================================

module tb_chunk_conservation;

  localparam int CYCLES = 200000;

  logic       clk = 1'b0;
  logic       pop;
  logic       pop_seg;
  logic       push;
  logic [3:0] push_chunk;
  logic       xfer_ready;
  logic       respond;
  logic       refill_error;
  int         cycle = 0;
  int         pops = 0;
  int         spills = 0;
  int         refills = 0;
  int         pop_pct = 50;
  int         push_pct = 50;

  always #5 clk = ~clk;

  fv_chunk_conservation u_harness (
    .i_clk          (clk),
    .i_pop          (pop),
    .i_pop_seg      (pop_seg),
    .i_push         (push),
    .i_push_chunk   (push_chunk),
    .i_xfer_ready   (xfer_ready),
    .i_respond      (respond),
    .i_refill_error (refill_error)
  );

  // Inputs change after the edge, as a free input does in the proof
  always @(negedge clk) begin
    if (cycle % 500 == 0) begin
      pop_pct  = $urandom % 100;
      push_pct = $urandom % 100;
    end
    pop          = ($urandom % 100) < pop_pct;
    pop_seg      = $urandom % 2;
    push         = ($urandom % 100) < push_pct;
    push_chunk   = 4'($urandom % 10);
    xfer_ready   = ($urandom % 4) != 0;
    respond      = ($urandom % 3) == 0;
    refill_error = ($urandom % 16) == 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.pop) pops++;
    if (u_harness.xfer_valid && xfer_ready) begin
      if (u_harness.xfer_write) spills++;
      else refills++;
    end
    if (cycle == CYCLES) begin
      $display("cycles %0d, pops %0d, spills %0d, refills %0d", cycle, pops, spills, refills);
      if (pops > 1000 && spills > 100 && refills > 100) begin
        $display("TEST PASSED");
      end else begin
        $error("too little traffic on the stack");
        $display("TEST FAILED");
      end
      $finish;
    end
  end

endmodule
