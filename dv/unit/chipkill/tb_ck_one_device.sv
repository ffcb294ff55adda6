// ============================================================================
// tb_ck_one_device.sv : random run of the one-device codec properties
// ============================================================================

module tb_ck_one_device;

  import mcc_pkg::*;
  import mcc_gf_pkg::*;

  localparam int CYCLES = 50000;

  logic                    clk;
  gf_t  [DATA_DEVICES-1:0] data;
  logic                    poison;
  logic [   DEV_IDX_W-1:0] position;
  gf_t                     error;
  logic                    erase;
  logic [   DEV_IDX_W-1:0] erase_dev;
  int                      corrected;

  fv_chipkill_one_device core (
      .i_clk      (clk),
      .i_data     (data),
      .i_poison   (poison),
      .i_position (position),
      .i_error    (error),
      .i_erase    (erase),
      .i_erase_dev(erase_dev)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // The properties themselves are the wrapper's assertions
  always @(posedge clk) begin
    if (core.fix && !erase && !poison) begin
      corrected++;
    end
  end

  initial begin
    corrected = 0;
    data      = '0;
    poison    = 1'b0;
    erase     = 1'b0;
    position  = '0;
    erase_dev = '0;
    error     = 8'h01;
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      for (int k = 0; k < DATA_DEVICES; k++) begin
        data[k] = 8'($urandom());
      end
      poison = ($urandom_range(0, 3) == 0);
      erase = ($urandom_range(0, 2) == 0);
      position = DEV_IDX_W'($urandom_range(0, DEVICES - 1));
      erase_dev = ($urandom_range(0, 1) == 0) ? position :
          DEV_IDX_W'($urandom_range(0, DEVICES - 1));
      error = ($urandom_range(0, 15) == 0) ? 8'h00 : 8'($urandom());
    end
    @(negedge clk);
    $display("one-device properties: %0d cycles, %0d normal-mode corrections", CYCLES, corrected);
    if (corrected < CYCLES / 10) begin
      $display("TEST FAILED (too few corrections seen)");
      $fatal(1, "coverage");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
