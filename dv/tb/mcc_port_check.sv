// ============================================================================
// mcc_port_check.sv : downstream burst exclusivity and address range
// ============================================================================

// Watches the top level's ports only. The register view is learned from the
// AXI4-Lite writes, and the downstream commands from their handshakes and
// responses (Interface 2.5, 4.5, 4.6 and 6.1).
module mcc_port_check
  import mcc_tb_pkg::*;
  import mcc_reg_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,

  // Register port writes
  input  logic         i_lite_awvalid,
  input  logic         i_lite_awready,
  input  logic [11:0]  i_lite_awaddr,
  input  logic         i_lite_wvalid,
  input  logic         i_lite_wready,
  input  logic [31:0]  i_lite_wdata,
  input  logic [3:0]   i_lite_wstrb,

  // Downstream commands and responses
  input  logic         i_mem_awvalid,
  input  logic         i_mem_awready,
  input  logic [7:0]   i_mem_awid,
  input  logic [36:0]  i_mem_awaddr,
  input  logic         i_mem_bvalid,
  input  logic         i_mem_bready,
  input  logic [7:0]   i_mem_bid,
  input  logic         i_mem_arvalid,
  input  logic         i_mem_arready,
  input  logic [7:0]   i_mem_arid,
  input  logic [36:0]  i_mem_araddr,
  input  logic         i_mem_rvalid,
  input  logic         i_mem_rready,
  input  logic [7:0]   i_mem_rid,
  input  logic         i_mem_rlast
);

  localparam int BURST_W = 31;

  typedef enum int {
    REGION_NONE,
    REGION_DESC,
    REGION_STACK,
    REGION_CHUNK
  } region_e;

  // ==========================================================================
  // Register view
  // ==========================================================================

  bit [31:0] reg_capacity;
  bit [31:0] reg_desc_lo;
  bit [31:0] reg_desc_hi;
  bit [31:0] reg_stack_lo;
  bit [31:0] reg_stack_hi;
  bit [31:0] reg_chunk_first;
  bit [31:0] reg_chunk_last;
  bit        init_started;
  bit        scrub_seen;

  // Lite write address and data, each held until its partner
  bit        lite_aw_held;
  bit [11:0] lite_aw_addr;
  bit        lite_w_held;
  bit [31:0] lite_w_data;
  bit [3:0]  lite_w_strb;

  function automatic bit [31:0] merged(bit [31:0] old_value, bit [31:0] data, bit [3:0] strb);
    merged = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
  endfunction

  function automatic void reg_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    case (addr)
      REG_CAPACITY:      reg_capacity    = merged(reg_capacity, data, strb);
      REG_DESC_BASE_LO:  reg_desc_lo     = merged(reg_desc_lo, data, strb);
      REG_DESC_BASE_HI:  reg_desc_hi     = merged(reg_desc_hi, data, strb);
      REG_STACK_BASE_LO: reg_stack_lo    = merged(reg_stack_lo, data, strb);
      REG_STACK_BASE_HI: reg_stack_hi    = merged(reg_stack_hi, data, strb);
      REG_CHUNK_FIRST:   reg_chunk_first = merged(reg_chunk_first, data, strb);
      REG_CHUNK_LAST:    reg_chunk_last  = merged(reg_chunk_last, data, strb);
      REG_CTRL: begin
        if (strb[0] && data[CTRL_INIT_LSB]) init_started = 1'b1;
        if (strb[0] && data[CTRL_SCRUB_EN_LSB]) scrub_seen = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Regions
  // ==========================================================================

  function automatic bit [36:0] desc_base();
    desc_base = {reg_desc_hi[4:0], reg_desc_lo[31:6], 6'd0};
  endfunction

  function automatic bit [36:0] stack_base();
    stack_base = {reg_stack_hi[4:0], reg_stack_lo[31:6], 6'd0};
  endfunction

  // Region of a byte address, from the registers as programmed now
  function automatic region_e region_of(bit [36:0] addr);
    longint unsigned a = 64'(addr);
    longint unsigned desc_lo = 64'(desc_base());
    longint unsigned desc_hi = desc_lo + 64 * 64'(reg_capacity[28:0]);
    longint unsigned first = 64'(reg_chunk_first[27:0]);
    longint unsigned last = 64'(reg_chunk_last[27:0]);
    longint unsigned chunks = last >= first ? last - first + 1 : 0;
    longint unsigned stack_lo = 64'(stack_base());
    // The stack takes 4 bytes per chunk of the range, in whole bursts
    longint unsigned stack_hi = stack_lo + 64 * ((4 * chunks + 63) / 64);
    if (a >= desc_lo && a < desc_hi) return REGION_DESC;
    if (a >= stack_lo && a < stack_hi) return REGION_STACK;
    if (chunks != 0 && a >= 512 * first && a < 512 * (last + 1)) return REGION_CHUNK;
    return REGION_NONE;
  endfunction

  function automatic string range_text();
    range_text = $sformatf("table %010x + %0d segments, stack %010x, chunks %07x to %07x",
                           desc_base(), reg_capacity[28:0], stack_base(),
                           reg_chunk_first[27:0], reg_chunk_last[27:0]);
  endfunction

  // ==========================================================================
  // Outstanding commands
  // ==========================================================================

  bit [BURST_W-1:0] aw_q[256][$];
  bit [BURST_W-1:0] ar_q[256][$];
  int unsigned      wr_open[bit [BURST_W-1:0]];
  int unsigned      rd_open[bit [BURST_W-1:0]];

  // Figures for the end of the run
  longint unsigned  seen_writes;
  longint unsigned  seen_reads;
  int unsigned      range_faults;
  int unsigned      excl_faults;

  // A read may overlap a write only as a scrub read or a line read that
  // meets a rewrite (Interface 2.5). Line reads lie in the chunk range, and
  // scrub reads there or, once scrub was enabled, in the descriptor table.
  function automatic bit read_may_overlap(region_e region);
    read_may_overlap = region == REGION_CHUNK || (region == REGION_DESC && scrub_seen);
  endfunction

  function automatic string write_clash(bit [BURST_W-1:0] burst);
    region_e region = region_of({burst, 6'd0});
    write_clash = "";
    if (wr_open.exists(burst))
      write_clash = $sformatf("write issued to burst %08x with %0d writes outstanding there",
                              burst, wr_open[burst]);
    else if (rd_open.exists(burst) && !read_may_overlap(region))
      write_clash = $sformatf("write issued to burst %08x (%s) with %0d reads outstanding there",
                              burst, region.name(), rd_open[burst]);
  endfunction

  function automatic string read_clash(bit [BURST_W-1:0] burst);
    region_e region = region_of({burst, 6'd0});
    read_clash = "";
    if (wr_open.exists(burst) && !read_may_overlap(region))
      read_clash = $sformatf("read issued to burst %08x (%s) with %0d writes outstanding there",
                             burst, region.name(), wr_open[burst]);
  endfunction

  function automatic string range_fault(bit write, bit [36:0] addr);
    range_fault = "";
    if (init_started && region_of(addr) == REGION_NONE)
      range_fault = $sformatf("downstream %s of %010x outside every region (%s)",
                              write ? "write" : "read", addr, range_text());
  endfunction

  function automatic void open_count(ref int unsigned counts[bit [BURST_W-1:0]],
                                     input bit [BURST_W-1:0] burst);
    if (counts.exists(burst)) counts[burst]++;
    else counts[burst] = 1;
  endfunction

  function automatic void close_count(ref int unsigned counts[bit [BURST_W-1:0]],
                                      input bit [BURST_W-1:0] burst);
    if (counts[burst] <= 1) counts.delete(burst);
    else counts[burst]--;
  endfunction

  function automatic void clear_state();
    reg_capacity    = '0;
    reg_desc_lo     = '0;
    reg_desc_hi     = '0;
    reg_stack_lo    = '0;
    reg_stack_hi    = '0;
    reg_chunk_first = '0;
    reg_chunk_last  = '0;
    init_started    = 1'b0;
    scrub_seen      = 1'b0;
    lite_aw_held    = 1'b0;
    lite_w_held     = 1'b0;
    foreach (aw_q[i]) aw_q[i].delete();
    foreach (ar_q[i]) ar_q[i].delete();
    wr_open.delete();
    rd_open.delete();
  endfunction

  initial clear_state();

  // ==========================================================================
  // Monitor
  // ==========================================================================

  // Responses close their commands before the commands of the same edge open.
  always @(posedge i_clk) begin
    bit [BURST_W-1:0] burst;
    string            text;
    if (!i_rst_n) begin
      clear_state();
    end else begin
      if (i_lite_awvalid && i_lite_awready) begin
        lite_aw_held = 1'b1;
        lite_aw_addr = i_lite_awaddr;
      end
      if (i_lite_wvalid && i_lite_wready) begin
        lite_w_held = 1'b1;
        lite_w_data = i_lite_wdata;
        lite_w_strb = i_lite_wstrb;
      end
      if (lite_aw_held && lite_w_held) begin
        reg_write({lite_aw_addr[11:2], 2'b00}, lite_w_data, lite_w_strb);
        lite_aw_held = 1'b0;
        lite_w_held  = 1'b0;
      end

      if (i_mem_bvalid && i_mem_bready) begin
        if (aw_q[i_mem_bid].size() == 0) begin
          fail($sformatf("port check: downstream B of ID %02x with no write outstanding",
                         i_mem_bid));
        end else begin
          close_count(wr_open, aw_q[i_mem_bid].pop_front());
        end
      end
      if (i_mem_rvalid && i_mem_rready && i_mem_rlast) begin
        if (ar_q[i_mem_rid].size() == 0) begin
          fail($sformatf("port check: downstream R of ID %02x with no read outstanding",
                         i_mem_rid));
        end else begin
          close_count(rd_open, ar_q[i_mem_rid].pop_front());
        end
      end

      if (i_mem_awvalid && i_mem_awready) begin
        burst = i_mem_awaddr[36:6];
        seen_writes++;
        text = range_fault(1'b1, i_mem_awaddr);
        if (text != "") begin
          range_faults++;
          fail({"port check: ", text});
        end
        text = write_clash(burst);
        if (text != "") begin
          excl_faults++;
          fail({"port check: ", text});
        end
        aw_q[i_mem_awid].push_back(burst);
        open_count(wr_open, burst);
      end
      if (i_mem_arvalid && i_mem_arready) begin
        burst = i_mem_araddr[36:6];
        seen_reads++;
        text = range_fault(1'b0, i_mem_araddr);
        if (text != "") begin
          range_faults++;
          fail({"port check: ", text});
        end
        text = read_clash(burst);
        if (text != "") begin
          excl_faults++;
          fail({"port check: ", text});
        end
        ar_q[i_mem_arid].push_back(burst);
        open_count(rd_open, burst);
      end
    end
  end

  final begin
    $display("port check: %0d downstream writes and %0d reads, %0d range and %0d exclusivity faults",
             seen_writes, seen_reads, range_faults, excl_faults);
  end

  // ==========================================================================
  // Self-test
  // ==========================================================================

  // Plants each kind of fault in the monitor's own state and returns how many
  // of them its checks report. The planted entries are removed again, so the
  // live view is left as it was. Called by a test with the port idle.
  function automatic int self_test();
    bit [BURST_W-1:0] desc_burst  = desc_base()[36:6];
    bit [BURST_W-1:0] stack_burst = stack_base()[36:6];
    bit [BURST_W-1:0] chunk_burst = BURST_W'(64'(reg_chunk_first[27:0]) * 8);
    bit [36:0]        wrapped;
    bit               scrub_kept = scrub_seen;
    self_test = 0;
    // Write after write, in each region
    open_count(wr_open, chunk_burst);
    if (write_clash(chunk_burst) != "") self_test++;
    close_count(wr_open, chunk_burst);
    open_count(wr_open, desc_burst);
    if (write_clash(desc_burst) != "") self_test++;
    close_count(wr_open, desc_burst);
    // Read against write on the stack, and on the table without scrub
    open_count(wr_open, stack_burst);
    if (read_clash(stack_burst) != "") self_test++;
    close_count(wr_open, stack_burst);
    open_count(rd_open, stack_burst);
    if (write_clash(stack_burst) != "") self_test++;
    close_count(rd_open, stack_burst);
    scrub_seen = 1'b0;
    open_count(rd_open, desc_burst);
    if (write_clash(desc_burst) != "") self_test++;
    close_count(rd_open, desc_burst);
    scrub_seen = scrub_kept;
    // Descriptor of segment 2^29 - 1, one past the table and the wrapped one
    wrapped = desc_base() + 37'(64 * ((64'd1 << 29) - 1));
    if (range_fault(1'b0, wrapped) != "") self_test++;
    if (range_fault(1'b0, desc_base() + 37'(64 * 64'(reg_capacity[28:0]))) != "") self_test++;
    if (range_fault(1'b1, desc_base() - 37'd64) != "") self_test++;
    // Legal cases that must stay quiet
    if (range_fault(1'b0, desc_base()) != "") self_test = -100;
    if (range_fault(1'b0, stack_base()) != "") self_test = -100;
    if (range_fault(1'b0, {chunk_burst, 6'd0}) != "") self_test = -100;
    open_count(rd_open, chunk_burst);
    if (write_clash(chunk_burst) != "") self_test = -100;
    close_count(rd_open, chunk_burst);
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_aw_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_awvalid |-> !$isunknown(i_mem_awaddr));
  a_ar_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mem_arvalid |-> !$isunknown(i_mem_araddr));

endmodule
