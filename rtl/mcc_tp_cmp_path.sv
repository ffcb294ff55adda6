// ============================================================================
// mcc_tp_cmp_path.sv : tracker pool compressor and write line buffers
// ============================================================================

module mcc_tp_cmp_path
  import mcc_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host write line, taken at its allocation
    input logic                   i_host,
    input logic [HOST_DATA_W-1:0] i_host_data,
    input logic [HOST_STRB_W-1:0] i_host_strb,
    input logic                   i_host_partial,
    input logic [    HSLOT_W-1:0] i_host_slot,

    // Merged line of a partial write, and the compressor's owner, set a
    // cycle ahead: the merged line when i_merge_sel, else the host line
    input logic                   i_merge,
    input logic                   i_merge_sel,
    input logic [    HSLOT_W-1:0] i_merge_slot,
    input logic [HOST_DATA_W-1:0] i_merge_data,

    // Compressed line towards its slot
    output logic               o_valid,
    output logic [        2:0] o_code,
    output logic [ GRAN_W-1:0] o_size,
    output logic [HSLOT_W-1:0] o_slot,
    output logic               o_second,

    // Write line buffer read port for the burst writer, data one cycle later
    input  logic                   i_wbuf_re,
    input  logic [    HSLOT_W-1:0] i_wbuf_slot,
    output logic [HOST_DATA_W-1:0] o_wbuf_data,
    output logic [HOST_STRB_W-1:0] o_wbuf_strb,

    // Compressed line read port for reads of buffered lines
    input  logic                   i_take_re,
    input  logic [    HSLOT_W-1:0] i_take_slot,
    output logic [HOST_DATA_W-1:0] o_take_data
);

  localparam int CMP_META = HSLOT_W + 1;
  localparam int WBUF_W = HOST_STRB_W + HOST_DATA_W;

  logic                   cmp_in_valid;
  logic [HOST_STRB_W-1:0] cmp_in_strb;
  logic                   cmp_in_partial;
  logic [   CMP_META-1:0] cmp_in_meta;
  logic [HOST_DATA_W-1:0] cmp_data;
  logic [HOST_STRB_W-1:0] cmp_strb;
  logic                   cmp_partial;
  logic [   CMP_META-1:0] cmp_meta;
  logic [     WBUF_W-1:0] wbuf_rdata;

  // ==========================================================================
  // Compressor
  // ==========================================================================

  // The compressor chooses the line itself, after its differences
  always_comb begin
    if (!i_merge_sel) begin
      cmp_in_strb    = i_host_strb;
      cmp_in_partial = i_host_partial;
      cmp_in_meta    = {1'b0, i_host_slot};
    end else begin
      cmp_in_strb    = '1;
      cmp_in_partial = 1'b0;
      cmp_in_meta    = {1'b1, i_merge_slot};
    end
  end

  assign cmp_in_valid = i_host || i_merge;

  mcc_compressor #(
      .META_W(CMP_META)
  ) u_compressor (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (cmp_in_valid),
      .i_data   (i_host_data),
      .i_alt    (i_merge_sel),
      .i_alt_data(i_merge_data),
      .i_strb   (cmp_in_strb),
      .i_partial(cmp_in_partial),
      .i_meta   (cmp_in_meta),
      .o_valid  (o_valid),
      .o_code   (o_code),
      .o_size   (o_size),
      .o_data   (cmp_data),
      .o_strb   (cmp_strb),
      .o_partial(cmp_partial),
      .o_meta   (cmp_meta)
  );

  assign o_slot   = cmp_meta[HSLOT_W-1:0];
  assign o_second = cmp_meta[HSLOT_W];

  // ==========================================================================
  // Write line buffers
  // ==========================================================================

  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(WBUF_W)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_we   (o_valid),
      .i_waddr(o_slot),
      .i_wdata({cmp_strb, cmp_data}),
      .i_re   (i_wbuf_re),
      .i_raddr(i_wbuf_slot),
      .o_rdata(wbuf_rdata)
  );

  // A copy of the compressed lines gives reads of buffered lines a read port
  // of their own, so they never wait for the burst writer
  mcc_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(HOST_DATA_W)
  ) u_wbuf_take (
      .i_clk  (i_clk),
      .i_we   (o_valid),
      .i_waddr(o_slot),
      .i_wdata(cmp_data),
      .i_re   (i_take_re),
      .i_raddr(i_take_slot),
      .o_rdata(o_take_data)
  );

  assign o_wbuf_data = wbuf_rdata[HOST_DATA_W-1:0];
  assign o_wbuf_strb = wbuf_rdata[WBUF_W-1:HOST_DATA_W];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cmp_passthrough_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && cmp_partial |-> !o_second);
  a_cmp_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_host && i_merge));
  a_cmp_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_host || !i_merge_sel) && (!i_merge || i_merge_sel));
`endif

endmodule
