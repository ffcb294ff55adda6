// ============================================================================
// ram_map_check.sv : random traffic check of one RAM wrapper shape
// ============================================================================

module ram_map_check #(
  parameter int  DEPTH       = 256,
  parameter int  WIDTH       = 256,
  parameter bit  SINGLE_PORT = 1'b1,
  parameter int  LANES       = 1,
  parameter bit  FORCE_MACRO = 1'b0,
  parameter int  CYCLES      = 4000,
  localparam int ADDR_W      = $clog2(DEPTH),
  localparam int LANE_W      = WIDTH / LANES
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_errors
);

  logic              en;
  logic              we;
  logic              re;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0]  wdata;
  logic [LANES-1:0]  wlane;
  logic [WIDTH-1:0]  rdata;

  if (LANES > 1 && SINGLE_PORT) begin : g_1rw_lanes
    mcc_ram_1rw_lanes #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .LANES (LANES)
    ) u_dut (
      .i_clk   (i_clk),
      .i_en    (en),
      .i_we    (we),
      .i_wlane (wlane),
      .i_addr  (waddr),
      .i_wdata (wdata),
      .o_rdata (rdata)
    );
  end else if (LANES > 1) begin : g_1r1w_lanes
    mcc_ram_1r1w_lanes #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .LANES (LANES)
    ) u_dut (
      .i_clk   (i_clk),
      .i_we    (we),
      .i_wlane (wlane),
      .i_waddr (waddr),
      .i_wdata (wdata),
      .i_re    (re),
      .i_raddr (raddr),
      .o_rdata (rdata)
    );
  end else if (SINGLE_PORT) begin : g_1rw
    mcc_ram_1rw #(
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .FORCE_MACRO (FORCE_MACRO)
    ) u_dut (
      .i_clk   (i_clk),
      .i_en    (en),
      .i_we    (we),
      .i_addr  (waddr),
      .i_wdata (wdata),
      .o_rdata (rdata)
    );
  end else begin : g_1r1w
    mcc_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH)
    ) u_dut (
      .i_clk   (i_clk),
      .i_we    (we),
      .i_waddr (waddr),
      .i_wdata (wdata),
      .i_re    (re),
      .i_raddr (raddr),
      .o_rdata (rdata)
    );
  end

  // --------------------------------------------------------------------------
  // Reference array and traffic
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] ref_mem [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               written [DEPTH];
  bit               expect_valid;
  int               reads;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom();
    end
    return word;
  endfunction

  initial begin
    o_done       = 1'b0;
    o_errors     = 0;
    expect_valid = 1'b0;
    reads        = 0;
    en           = 1'b0;
    we           = 1'b0;
    re           = 1'b0;
    waddr        = '0;
    raddr        = '0;
    wdata        = '0;
    wlane        = '1;

    // Fill every word first, so that every read has a known answer
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge i_clk);
      en    = 1'b1;
      we    = 1'b1;
      re    = 1'b0;
      waddr = ADDR_W'(word);
      wdata = random_word();
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      en    = ($urandom_range(0, 3) != 0);
      we    = en && ($urandom_range(0, 1) != 0);
      re    = SINGLE_PORT ? (en && !we) : ($urandom_range(0, 2) != 0);
      waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ($urandom_range(0, 7) == 0) ? waddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      wlane = (LANES > 1 && $urandom_range(0, 1) != 0) ? LANES'($urandom()) : '1;
      if (!SINGLE_PORT) begin
        we = ($urandom_range(0, 1) != 0);
      end
    end

    @(negedge i_clk);
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    repeat (3) @(negedge i_clk);
    if (reads < CYCLES / 8) begin
      $error("ram_map_check %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads);
      o_errors++;
    end
    o_done = 1'b1;
  end

  // Expected read data; the written word counts for the next read only
  always @(posedge i_clk) begin
    if (SINGLE_PORT ? (en && !we) : re) begin
      expected     <= ref_mem[SINGLE_PORT ? waddr : raddr];
      expect_valid <= 1'b1;
    end
    if (SINGLE_PORT ? (en && we) : we) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (wlane[lane]) begin
          ref_mem[waddr][lane*LANE_W+:LANE_W] <= wdata[lane*LANE_W+:LANE_W];
        end
      end
    end
  end

  always @(negedge i_clk) begin
    if (expect_valid) begin
      reads++;
      if (rdata !== expected) begin
        if (o_errors < 5) begin
          $error("ram_map_check %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
        end
        o_errors++;
      end
    end
  end

endmodule
