// ============================================================================
// mcc_tb_pkg.sv : shared testbench types, clock count and log
// ============================================================================

package mcc_tb_pkg;

  localparam bit [1:0] BURST_FIXED = 2'd0;
  localparam bit [1:0] BURST_INCR  = 2'd1;
  localparam bit [1:0] BURST_WRAP  = 2'd2;

  localparam bit [1:0] RESP_OKAY   = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  typedef bit [511:0] line_q_t[$];
  typedef bit [63:0]  strb_q_t[$];

  // ==========================================================================
  // Run state
  // ==========================================================================

  longint unsigned cycle;
  int              log_fd;
  int              errors;
  string           out_dir = "build/verif";

  // Only the first failures are printed; a broken block repeats them every cycle.
  function automatic void fail(string text);
    errors++;
    if (errors > 40) return;
    $display("ERROR   [%0d] %s", cycle, text);
    if (log_fd != 0) $fdisplay(log_fd, "TBERR %0d %s", cycle, text);
    if (errors == 40) $display("ERROR   further errors are counted, not printed");
  endfunction

  function automatic void note(string text);
    if (log_fd != 0) $fdisplay(log_fd, "%s", text);
  endfunction

  // ==========================================================================
  // Burst writer groups
  // ==========================================================================

  // Every group that the burst writer takes, in order, from its group check
  typedef struct {
    longint unsigned cycle;
    bit [30:0]       burst;
    int unsigned     age;
    int unsigned     count;
    int unsigned     slot;
  } bw_group_t;

  bw_group_t bw_group_log[$];

  // ==========================================================================
  // Register port requests
  // ==========================================================================

  // The register driver's engine serves these; a class task keeps every call
  // site a plain call instead of a copy of the handshake.
  bit        lite_busy;
  bit        lite_pending;
  bit        lite_write;
  bit [11:0] lite_addr;
  bit [31:0] lite_data;
  bit [31:0] lite_rdata;
  bit [1:0]  lite_resp;

  class mcc_lite_port;
    static task automatic access(bit write, bit [11:0] addr, bit [31:0] data,
                                 output bit [31:0] rdata, output bit [1:0] resp);
      wait (!lite_busy);
      lite_busy    = 1'b1;
      lite_write   = write;
      lite_addr    = addr;
      lite_data    = data;
      lite_pending = 1'b1;
      wait (!lite_pending);
      rdata     = lite_rdata;
      resp      = lite_resp;
      lite_busy = 1'b0;
    endtask
  endclass

  // ==========================================================================
  // Host transaction
  // ==========================================================================

  class mcc_axi_txn;
    int unsigned     number;
    bit              write;
    bit [7:0]        id;
    bit [39:0]       addr;
    bit [7:0]        len;
    bit [2:0]        size;
    bit [1:0]        burst;
    bit [511:0]      data[$];
    bit [63:0]       strb[$];
    bit [1:0]        resp[$];
    longint unsigned t_queued;
    longint unsigned t_addr;
    longint unsigned t_first;
    longint unsigned t_done;
    int              w_sent;
    bit              addr_done;
    bit              done;

    function new(bit write_in, bit [7:0] id_in, bit [39:0] addr_in, bit [7:0] len_in,
                 bit [2:0] size_in, bit [1:0] burst_in);
      write = write_in;
      id    = id_in;
      addr  = addr_in;
      len   = len_in;
      size  = size_in;
      burst = burst_in;
    endfunction

    function automatic bit [39:0] beat_addr(int beat);
      /*verilator no_inline_task*/
      return mcc_tb_pkg::beat_addr(addr, len, size, burst, beat);
    endfunction

    function automatic bit [1:0] worst_resp();
      bit [1:0] worst = RESP_OKAY;
      foreach (resp[i]) if (resp[i] > worst) worst = resp[i];
      return worst;
    endfunction
  endclass

  // ==========================================================================
  // Burst addressing
  // ==========================================================================

  function automatic bit [39:0] beat_addr(bit [39:0] start, bit [7:0] len, bit [2:0] size,
                                          bit [1:0] burst, int beat);
    /*verilator no_inline_task*/
    bit [39:0] bytes   = 40'd1 << size;
    bit [39:0] aligned = (start >> size) << size;
    bit [39:0] total   = bytes * (len + 1);
    bit [39:0] base;
    if (burst == BURST_FIXED || beat == 0) return start;
    if (burst == BURST_INCR) return aligned + bytes * beat;
    base = (start / total) * total;
    return base + ((start - base + bytes * beat) % total);
  endfunction

  // Byte lanes of one beat, as AXI4 defines them for narrow and unaligned transfers
  function automatic bit [63:0] beat_lanes(bit [39:0] start, bit [7:0] len, bit [2:0] size,
                                           bit [1:0] burst, int beat);
    /*verilator no_inline_task*/
    bit [39:0] address = beat_addr(start, len, size, burst, beat);
    int        bytes   = 1 << size;
    int        low     = address % 64;
    int        high    = ((address >> size) << size) % 64 + bytes - 1;
    bit [63:0] lanes   = '0;
    for (int lane = low; lane <= high; lane++) lanes[lane] = 1'b1;
    return lanes;
  endfunction

  function automatic string hex512(bit [511:0] value);
    /*verilator no_inline_task*/
    return $sformatf("%0128x", value);
  endfunction

endpackage
