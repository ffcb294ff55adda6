// ============================================================================
// mcc_bw_state.sv : group state by first slot, scrub entry in flops
// ============================================================================

module mcc_bw_state #(
  parameter  int TRACKERS = 128,
  parameter  int WIDTH    = 64,
  localparam int HSLOT_W  = $clog2(TRACKERS),
  localparam int GIDX_W   = $clog2(TRACKERS + 1)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_we,
  input  logic [GIDX_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic              i_re,
  input  logic [GIDX_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata
);

  // Index TRACKERS is the scrub rewrite, kept beside the slot RAM so the RAM
  // keeps a depth of whole macros. Read data one cycle after i_re, held
  // until the next read.
  localparam logic [GIDX_W-1:0] SCRUB_IDX = GIDX_W'(TRACKERS);

  logic             ram_we;
  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] scrub_r;
  logic [WIDTH-1:0] scrub_rdata_r;
  logic             rd_scrub_r;

  assign ram_we = i_we && (i_waddr != SCRUB_IDX);

  mcc_ram_1r1w #(
    .DEPTH (TRACKERS),
    .WIDTH (WIDTH)
  ) u_ram (
    .i_clk   (i_clk),
    .i_we    (ram_we),
    .i_waddr (i_waddr[HSLOT_W-1:0]),
    .i_wdata (i_wdata),
    .i_re    (i_re && (i_raddr != SCRUB_IDX)),
    .i_raddr (i_raddr[HSLOT_W-1:0]),
    .o_rdata (ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_scrub_r <= 1'b0;
    end else if (i_re) begin
      rd_scrub_r <= (i_raddr == SCRUB_IDX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we && (i_waddr == SCRUB_IDX)) begin
      scrub_r <= i_wdata;
    end
    if (i_re && (i_raddr == SCRUB_IDX)) begin
      scrub_rdata_r <= scrub_r;
    end
  end

  assign o_rdata = rd_scrub_r ? scrub_rdata_r : ram_rdata;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TRACKERS == (1 << HSLOT_W))
    else $error("mcc_bw_state: TRACKERS must be a power of two");
  end

  a_addr_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_we |-> i_waddr <= SCRUB_IDX) and (i_re |-> i_raddr <= SCRUB_IDX));
`endif

endmodule
