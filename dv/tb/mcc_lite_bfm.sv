// ============================================================================
// mcc_lite_bfm.sv : AXI4-Lite register driver
// ============================================================================

module mcc_lite_bfm
  import mcc_tb_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,

  output logic        o_awvalid,
  input  logic        i_awready,
  output logic [11:0] o_awaddr,
  output logic        o_wvalid,
  input  logic        i_wready,
  output logic [31:0] o_wdata,
  output logic [3:0]  o_wstrb,
  input  logic        i_bvalid,
  output logic        o_bready,
  input  logic [1:0]  i_bresp,
  output logic        o_arvalid,
  input  logic        i_arready,
  output logic [11:0] o_araddr,
  input  logic        i_rvalid,
  output logic        o_rready,
  input  logic [31:0] i_rdata,
  input  logic [1:0]  i_rresp,

  input  logic        i_irq
);

  localparam int TIMEOUT = 2000;

  initial begin
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  end

  // A reset ends any access in progress
  function automatic void abort();
    o_awvalid <= 1'b0;
    o_wvalid  <= 1'b0;
    o_bready  <= 1'b0;
    o_arvalid <= 1'b0;
    o_rready  <= 1'b0;
    lite_busy    = 1'b0;
    lite_pending = 1'b0;
  endfunction

  // ==========================================================================
  // Accesses
  // ==========================================================================

  initial begin
    bit aw_done;
    bit w_done;
    int waited;
    forever begin
      while (!lite_pending) @(posedge i_clk);
      aw_done = !lite_write;
      w_done  = !lite_write;
      waited  = 0;
      o_awvalid <= lite_write;
      o_awaddr  <= lite_addr;
      o_wvalid  <= lite_write;
      o_wdata   <= lite_data;
      o_wstrb   <= 4'hf;
      o_bready  <= lite_write;
      o_arvalid <= !lite_write;
      o_araddr  <= lite_addr;
      o_rready  <= !lite_write;
      forever begin
        @(posedge i_clk);
        if (!lite_pending) break;
        if (o_awvalid && i_awready) begin
          aw_done = 1'b1;
          o_awvalid <= 1'b0;
        end
        if (o_wvalid && i_wready) begin
          w_done = 1'b1;
          o_wvalid <= 1'b0;
        end
        if (o_arvalid && i_arready) o_arvalid <= 1'b0;
        if (lite_write && i_bvalid && !(aw_done && w_done))
          fail($sformatf("register B before address and data of %03x", lite_addr));
        if (lite_write && i_bvalid && o_bready) begin
          lite_resp = i_bresp;
          note($sformatf("LW %0d %03x %08x %0d", cycle, lite_addr, lite_data, lite_resp));
          break;
        end
        if (!lite_write && i_rvalid && o_rready) begin
          lite_rdata = i_rdata;
          lite_resp  = i_rresp;
          note($sformatf("LR %0d %03x %08x %0d", cycle, lite_addr, lite_rdata, lite_resp));
          break;
        end
        if (++waited > TIMEOUT) begin
          fail($sformatf("register %s %03x got no response", lite_write ? "write" : "read",
                         lite_addr));
          break;
        end
      end
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_bready  <= 1'b0;
      o_arvalid <= 1'b0;
      o_rready  <= 1'b0;
      lite_pending = 1'b0;
    end
  end

  task automatic write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
    bit [31:0] unused;
    mcc_lite_port::access(1'b1, addr, data, unused, resp);
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    mcc_lite_port::access(1'b0, addr, 0, data, resp);
  endtask

  // ==========================================================================
  // Shorthands
  // ==========================================================================

  task automatic wr(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != RESP_OKAY) fail($sformatf("register write %03x answered %0d", addr, resp));
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY) fail($sformatf("register read %03x answered %0d", addr, resp));
  endtask

  // Poll until (value & mask) == want, or fail after limit cycles
  task automatic poll(bit [11:0] addr, bit [31:0] mask, bit [31:0] want, int limit,
                      output bit [31:0] value);
    longint unsigned start = cycle;
    do begin
      rd(addr, value);
      if ((value & mask) == want) return;
      repeat (8) @(posedge i_clk);
    end while (cycle - start < limit);
    fail($sformatf("register %03x stayed %08x, waiting for %08x under %08x", addr, value,
                   want, mask));
  endtask

endmodule
