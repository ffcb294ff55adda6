// ============================================================================
// tb_compressor.sv : compressor and decompressor unit testbench
// ============================================================================

module tb_compressor;

  import mcc_pkg::*;

  localparam int META_W = 16;
  localparam int MAX_VECTORS = 4096;
  localparam int WATCHDOG = 200000;

  typedef struct packed {
    logic [3:0]             partial;
    logic [HOST_STRB_W-1:0] strb;
    logic [HOST_DATA_W-1:0] data;
    logic [3:0]             exp_code;
    logic [3:0]             exp_size;
    logic [HOST_DATA_W-1:0] exp_data;
  } vector_t;

  logic [$bits(vector_t)-1:0] vector_mem      [MAX_VECTORS];
  int                         vector_count;

  // ==========================================================================
  // Designs under test
  // ==========================================================================

  logic                       clk;
  logic                       rst_n;

  logic                       cmp_in_valid;
  logic [    HOST_DATA_W-1:0] cmp_in_data;
  logic                       cmp_in_alt;
  logic [    HOST_STRB_W-1:0] cmp_in_strb;
  logic                       cmp_in_partial;
  logic [         META_W-1:0] cmp_in_meta;
  logic                       cmp_out_valid;
  logic [                2:0] cmp_out_code;
  logic [         GRAN_W-1:0] cmp_out_size;
  logic [    HOST_DATA_W-1:0] cmp_out_data;
  logic [    HOST_STRB_W-1:0] cmp_out_strb;
  logic                       cmp_out_partial;
  logic [         META_W-1:0] cmp_out_meta;

  logic                       dec_in_valid;
  logic [      DS_DATA_W-1:0] dec_in_burst;
  logic [                2:0] dec_in_gran;
  logic [                2:0] dec_in_code;
  logic [         META_W-1:0] dec_in_meta;
  logic                       dec_out_valid;
  logic [    HOST_DATA_W-1:0] dec_out_line;
  logic [         META_W-1:0] dec_out_meta;

  mcc_compressor #(
      .META_W(META_W)
  ) compressor (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (cmp_in_valid),
      .i_data   (cmp_in_alt ? ~cmp_in_data : cmp_in_data),
      .i_alt    (cmp_in_alt),
      .i_alt_data(cmp_in_alt ? cmp_in_data : ~cmp_in_data),
      .i_strb   (cmp_in_strb),
      .i_partial(cmp_in_partial),
      .i_meta   (cmp_in_meta),
      .o_valid  (cmp_out_valid),
      .o_code   (cmp_out_code),
      .o_size   (cmp_out_size),
      .o_data   (cmp_out_data),
      .o_strb   (cmp_out_strb),
      .o_partial(cmp_out_partial),
      .o_meta   (cmp_out_meta)
  );

  mcc_decompressor #(
      .META_W(META_W)
  ) decompressor (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(dec_in_valid),
      .i_burst(dec_in_burst),
      .i_gran (dec_in_gran),
      .i_code (dec_in_code),
      .i_meta (dec_in_meta),
      .o_valid(dec_out_valid),
      .o_line (dec_out_line),
      .o_meta (dec_out_meta)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Scoreboards
  // ==========================================================================

  typedef struct {
    vector_t vector;
    longint  out_edge;
    int      index;
  } cmp_item_t;

  typedef struct {
    logic [HOST_DATA_W-1:0] line;
    longint                 out_edge;
    int                     index;
    int                     gran;
  } dec_item_t;

  longint                      edge_count;
  int                          errors;
  int                          cmp_checked;
  int                          dec_checked;
  int                          code_seen   [          8];
  int                          gran_seen   [          8];
  cmp_item_t                   cmp_queue   [          $];
  dec_item_t                   dec_queue   [          $];
  cmp_item_t                   cmp_staged;
  dec_item_t                   dec_staged;

  // Compressor results kept for the round trip
  logic      [HOST_DATA_W-1:0] rtl_packed  [MAX_VECTORS];
  logic      [            2:0] rtl_code    [MAX_VECTORS];
  logic      [            3:0] rtl_size    [MAX_VECTORS];

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (rst_n) begin
      if (cmp_in_valid) begin
        cmp_item_t item;
        item = cmp_staged;
        item.out_edge = edge_count + 3;
        cmp_queue.push_back(item);
      end
      if (dec_in_valid) begin
        dec_item_t item;
        item = dec_staged;
        item.out_edge = edge_count + 2;
        dec_queue.push_back(item);
      end
      if (cmp_out_valid) begin
        check_compressor();
      end else if (cmp_queue.size() != 0 && cmp_queue[0].out_edge <= edge_count) begin
        fail($sformatf("compressor: vector %0d missing at edge %0d", cmp_queue[0].index, edge_count
             ));
        void'(cmp_queue.pop_front());
      end
      if (dec_out_valid) begin
        check_decompressor();
      end else if (dec_queue.size() != 0 && dec_queue[0].out_edge <= edge_count) begin
        fail($sformatf(
             "decompressor: vector %0d missing at edge %0d", dec_queue[0].index, edge_count));
        void'(dec_queue.pop_front());
      end
    end
  end

  function automatic void check_compressor();
    cmp_item_t item;
    if (cmp_queue.size() == 0) begin
      fail("compressor: output with nothing in flight");
      return;
    end
    item = cmp_queue.pop_front();
    cmp_checked++;
    if (item.out_edge != edge_count) begin
      fail($sformatf(
           "compressor: vector %0d at edge %0d, expected %0d", item.index, edge_count, item.out_edge
           ));
    end
    if (cmp_out_meta !== META_W'(item.index)) begin
      fail($sformatf("compressor: vector %0d meta %0d", item.index, cmp_out_meta));
    end
    if (cmp_out_partial !== item.vector.partial[0] || cmp_out_strb !== item.vector.strb) begin
      fail($sformatf("compressor: vector %0d partial or strobes changed", item.index));
    end
    rtl_packed[item.index] = cmp_out_data;
    rtl_code[item.index]   = cmp_out_code;
    rtl_size[item.index]   = cmp_out_size;
    if (item.vector.partial[0]) begin
      if (cmp_out_data !== item.vector.data) begin
        fail($sformatf("compressor: vector %0d partial data changed", item.index));
      end
    end else begin
      code_seen[item.vector.exp_code[2:0]]++;
      if (cmp_out_code !== item.vector.exp_code[2:0] || cmp_out_size !== item.vector.exp_size) begin
        fail($sformatf(
             "compressor: vector %0d code %0d size %0d, expected %0d %0d",
             item.index,
             cmp_out_code,
             cmp_out_size,
             item.vector.exp_code,
             item.vector.exp_size
             ));
      end
      if (cmp_out_data !== item.vector.exp_data) begin
        fail($sformatf(
             "compressor: vector %0d packed %h, expected %h",
             item.index,
             cmp_out_data,
             item.vector.exp_data
             ));
      end
    end
  endfunction

  function automatic void check_decompressor();
    dec_item_t item;
    if (dec_queue.size() == 0) begin
      fail("decompressor: output with nothing in flight");
      return;
    end
    item = dec_queue.pop_front();
    dec_checked++;
    if (item.out_edge != edge_count) begin
      fail($sformatf(
           "decompressor: vector %0d at edge %0d, expected %0d",
           item.index,
           edge_count,
           item.out_edge
           ));
    end
    if (dec_out_meta !== META_W'(item.index)) begin
      fail($sformatf("decompressor: vector %0d meta %0d", item.index, dec_out_meta));
    end
    if (dec_out_line !== item.line) begin
      fail($sformatf(
           "decompressor: vector %0d granule %0d line %h, expected %h",
           item.index,
           item.gran,
           dec_out_line,
           item.line
           ));
    end
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Expected values travel with the inputs, through the same kind of update
  task automatic cmp_send(input int index);
    vector_t   vector;
    cmp_item_t item;
    vector        = vector_t'(vector_mem[index]);
    item.vector   = vector;
    item.index    = index;
    item.out_edge = 0;
    @(negedge clk);
    cmp_in_valid   = 1'b1;
    cmp_in_data    = vector.data;
    cmp_in_alt     = 1'($urandom());
    cmp_in_strb    = vector.strb;
    cmp_in_partial = vector.partial[0];
    cmp_in_meta    = META_W'(index);
    cmp_staged     = item;
    @(posedge clk);
  endtask

  // The packed line at granule gran, other granules holding unrelated bytes
  task automatic dec_send(input int index, input int gran, input logic [HOST_DATA_W-1:0] stored,
                          input logic [2:0] code, input logic [3:0] size,
                          input logic [HOST_DATA_W-1:0] line);
    logic      [DS_DATA_W-1:0] burst;
    logic      [DS_DATA_W-1:0] keep;
    dec_item_t                 item;
    for (int w = 0; w < DS_DATA_W / 32; w++) begin
      burst[32*w+:32] = $urandom();
    end
    keep = (DS_DATA_W'(1) << (64 * size)) - 1'b1;
    if (size == 4'd8) begin
      keep = '1;
    end
    burst         = (burst & ~(keep << (64 * gran))) | ((stored & keep) << (64 * gran));
    item.line     = line;
    item.index    = index;
    item.gran     = gran;
    item.out_edge = 0;
    gran_seen[gran]++;
    @(negedge clk);
    dec_in_valid = 1'b1;
    dec_in_burst = burst;
    dec_in_gran  = 3'(gran);
    dec_in_code  = code;
    dec_in_meta  = META_W'(index);
    dec_staged   = item;
    @(posedge clk);
  endtask

  // Inputs change on the falling edge only
  task automatic idle();
    cmp_in_valid = 1'b0;
    cmp_in_data  = 'x;
    cmp_in_strb  = 'x;
    dec_in_valid = 1'b0;
    dec_in_burst = 'x;
    dec_in_gran  = 'x;
    dec_in_code  = 'x;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      idle();
      @(posedge clk);
    end
  endtask

  task automatic drain();
    wait_cycles(1);
    while (cmp_queue.size() != 0 || dec_queue.size() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(3);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string path;

  initial begin
    edge_count     = 0;
    errors         = 0;
    cmp_checked    = 0;
    dec_checked    = 0;
    rst_n          = 1'b0;
    cmp_in_partial = 1'b0;
    cmp_in_meta    = '0;
    dec_in_meta    = '0;
    idle();
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "dv/tests/cases/cmp_vectors.hex";
    end
    foreach (vector_mem[i]) vector_mem[i] = '0;
    $readmemh(path, vector_mem);
    vector_count = 0;
    while (vector_count < MAX_VECTORS && vector_mem[vector_count] != '0) begin
      vector_count++;
    end
    if (vector_count < 100) begin
      $display("TEST FAILED (only %0d vectors in %s)", vector_count, path);
      $fatal(1, "no vectors");
    end

    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(1);

    // One line per cycle, then with random gaps
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < vector_count; i++) begin
        cmp_send(i);
        if (pass == 1) begin
          wait_cycles($urandom_range(0, 2));
        end
      end
      drain();
    end

    // Expected packed lines at every granule where they fit, back to back
    for (int i = 0; i < vector_count; i++) begin
      vector_t vector;
      vector = vector_t'(vector_mem[i]);
      if (vector.partial[0]) begin
        continue;
      end
      for (int gran = 0; gran + int'(vector.exp_size) <= GRANULES && gran < GRANULES; gran++) begin
        dec_send(i, gran, vector.exp_data, vector.exp_code[2:0], vector.exp_size, vector.data);
      end
    end
    drain();

    // Round trip of the compressor's own output, with random gaps
    for (int i = 0; i < vector_count; i++) begin
      vector_t vector;
      vector = vector_t'(vector_mem[i]);
      if (vector.partial[0]) begin
        continue;
      end
      for (int gran = 0; gran + int'(rtl_size[i]) <= GRANULES && gran < GRANULES; gran++) begin
        dec_send(i, gran, rtl_packed[i], rtl_code[i], rtl_size[i], vector.data);
        wait_cycles($urandom_range(0, 3) == 0 ? 1 : 0);
      end
    end
    drain();

    $display("compressor: %0d lines checked, codes %0d %0d %0d %0d %0d %0d %0d %0d", cmp_checked,
             code_seen[0], code_seen[1], code_seen[2], code_seen[3], code_seen[4], code_seen[5],
             code_seen[6], code_seen[7]);
    $display("decompressor: %0d lines checked, granules %0d %0d %0d %0d %0d %0d %0d %0d",
             dec_checked, gran_seen[0], gran_seen[1], gran_seen[2], gran_seen[3], gran_seen[4],
             gran_seen[5], gran_seen[6], gran_seen[7]);
    foreach (code_seen[c]) begin
      if (code_seen[c] == 0 || gran_seen[c] == 0) begin
        fail($sformatf("code or granule %0d never checked", c));
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
