// ============================================================================
// mcc_ddr5_model.sv : behavioural DDR5 controller behind the memory port
// ============================================================================

module mcc_ddr5_model
  import mcc_tb_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,

  input  logic         i_awvalid,
  output logic         o_awready,
  input  logic [7:0]   i_awid,
  input  logic [36:0]  i_awaddr,
  input  logic [7:0]   i_awlen,
  input  logic [2:0]   i_awsize,
  input  logic [1:0]   i_awburst,
  input  logic         i_wvalid,
  output logic         o_wready,
  input  logic [511:0] i_wdata,
  input  logic [63:0]  i_wstrb,
  input  logic [127:0] i_wuser,
  input  logic         i_wlast,
  output logic         o_bvalid,
  input  logic         i_bready,
  output logic [7:0]   o_bid,
  output logic [1:0]   o_bresp,
  input  logic         i_arvalid,
  output logic         o_arready,
  input  logic [7:0]   i_arid,
  input  logic [36:0]  i_araddr,
  input  logic [7:0]   i_arlen,
  input  logic [2:0]   i_arsize,
  input  logic [1:0]   i_arburst,
  output logic         o_rvalid,
  input  logic         i_rready,
  output logic [7:0]   o_rid,
  output logic [511:0] o_rdata,
  output logic [127:0] o_ruser,
  output logic [1:0]   o_rresp,
  output logic         o_rlast,

  input  logic         i_nrr_valid,
  output logic         o_nrr_ready,
  input  logic         i_nrr_subch,
  input  logic         i_nrr_rank,
  input  logic [4:0]   i_nrr_bank,
  input  logic [16:0]  i_nrr_row
);

  localparam int FAULT_DEVICE = 0;
  localparam int FAULT_DQ     = 1;
  localparam int FAULT_BEAT   = 2;

  typedef struct {
    bit         subch;
    bit         rank;
    int         device;
    bit [63:0]  pattern;    // nibble per beat
    bit         permanent;
    int         remaining;
    bit         any_burst;
    bit [30:0]  burst;
  } fault_t;

  typedef struct {
    bit [30:0]  burst;
    bit         write;
    bit [1:0]   resp;
    int         remaining;
  } bus_error_t;

  typedef struct {
    bit [7:0]        id;
    bit [30:0]       burst;
    longint unsigned ready;
    longint unsigned seq;
    bit              held;
    bit [511:0]      data;
    bit [127:0]      user;
  } pending_t;

  typedef struct {
    longint unsigned cycle;
    bit [511:0]      data;
    bit [127:0]      user;
  } write_t;

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned     rd_latency_min = 40;
  int unsigned     rd_latency_max = 40;
  int unsigned     wr_latency_min = 20;
  int unsigned     wr_latency_max = 20;
  int unsigned     aw_stall_pct   = 0;
  int unsigned     w_stall_pct    = 0;
  int unsigned     ar_stall_pct   = 0;
  int unsigned     r_gap_pct      = 0;
  int unsigned     b_gap_pct      = 0;
  int unsigned     nrr_stall_pct  = 0;
  bit              nrr_hold       = 1'b0;
  bit              hold_r         = 1'b0;   // hold every R until cleared
  bit              hold_b         = 1'b0;   // hold every B until cleared
  bit              read_at_issue  = 1'b0;   // a read returns the burst as at its AR
  int unsigned     rh_threshold   = 0;      // 0 leaves the count unchecked
  longint unsigned rh_clear_period = 0;
  longint unsigned rh_clear_next   = 0;

  // ==========================================================================
  // State
  // ==========================================================================

  bit [511:0]      mem_data[bit [30:0]];
  bit [127:0]      mem_user[bit [30:0]];
  fault_t          faults[$];
  bus_error_t      bus_errors[$];

  pending_t        rd_pending[$];
  pending_t        wr_pending[$];
  bit [36:0]       aw_addr_q[$];
  bit [7:0]        aw_id_q[$];
  longint unsigned rd_id_ready[256];
  longint unsigned wr_id_ready[256];
  bit [1:0]        wr_resp_q[longint unsigned];
  longint unsigned seq;

  int unsigned     act_count[bit [23:0]];
  bit              act_seen[bit [23:0]];
  bit              act_failed[bit [23:0]];
  int unsigned     act_peak;
  int unsigned     reads;
  int unsigned     writes;
  int unsigned     burst_reads[bit [30:0]];
  int unsigned     burst_writes[bit [30:0]];
  int unsigned     faults_applied;
  int unsigned     nrr_count;

  // Cycle of every R and AR and every written burst, kept only when a test
  // asks for it
  bit              track_returns;
  longint unsigned returns[bit [30:0]][$];
  longint unsigned issues[bit [30:0]][$];
  write_t          written[bit [30:0]][$];

  // Latencies for the next reads of one burst, each taken by one AR
  int unsigned     read_delays[bit [30:0]][$];
  int unsigned     read_delay_max;

  // Write response latency of chosen bursts, for every write until cleared,
  // and the cycle of every B handshake when returns are tracked
  int unsigned     write_delays[bit [30:0]];
  longint unsigned acks[bit [30:0]][$];
  bit [30:0]       b_burst;

  function automatic bit draw(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit [23:0] row_key(bit [36:0] addr);
    mcc_pkg::dram_loc_t loc = mcc_pkg::dram_decode(addr);
    return {loc.subch, loc.rank, loc.bank, loc.row};
  endfunction

  function automatic int unsigned latency(int unsigned low, int unsigned high);
    return (high > low) ? $urandom_range(high, low) : low;
  endfunction

  // Content of a burst never written: not a codeword, so a read of it shows up
  function automatic bit [511:0] garbage(bit [30:0] burst);
    return {16{32'hA5C3_0000 ^ {1'b0, burst}}};
  endfunction

  // ==========================================================================
  // Test interface
  // ==========================================================================

  function automatic bit [63:0] make_pattern(int kind);
    /*verilator no_inline_task*/
    bit [63:0] pattern = '0;
    int        bit_lane;
    case (kind)
      FAULT_DEVICE: begin
        while (pattern == '0) pattern = {$urandom(), $urandom()};
      end
      FAULT_DQ: begin
        bit_lane = $urandom_range(3);
        while (pattern == '0)
          for (int beat = 0; beat < 16; beat++) pattern[4*beat+bit_lane] = $urandom_range(1);
      end
      default: begin
        pattern[4*$urandom_range(15)+:4] = 4'($urandom_range(15, 1));
      end
    endcase
    return pattern;
  endfunction

  function automatic void add_fault_pattern(bit subch, bit rank, int device, int kind,
                                            bit [63:0] pattern, bit permanent, int count,
                                            bit any_burst, bit [30:0] burst);
    fault_t fault;
    fault.subch     = subch;
    fault.rank      = rank;
    fault.device    = device;
    fault.pattern   = pattern;
    fault.permanent = permanent;
    fault.remaining = count;
    fault.any_burst = any_burst;
    fault.burst     = burst;
    faults.push_back(fault);
    note($sformatf("FAULT %0d %0d %0d %0d %0d %016x %0d %0d %0d %08x", cycle, subch, rank, device,
                   kind, pattern, permanent, count, any_burst, burst));
  endfunction

  function automatic void add_fault(bit subch, bit rank, int device, int kind, bit permanent,
                                    int count, bit any_burst, bit [30:0] burst);
    add_fault_pattern(subch, rank, device, kind, make_pattern(kind), permanent, count, any_burst,
                      burst);
  endfunction

  // Fault on one burst, wherever it lies
  function automatic void add_burst_fault(bit [30:0] burst, int device, int kind,
                                          bit [63:0] pattern, bit permanent, int count);
    mcc_pkg::dram_loc_t loc = mcc_pkg::dram_decode({burst, 6'd0});
    add_fault_pattern(loc.subch, loc.rank, device, kind, pattern == 0 ? make_pattern(kind) : pattern,
                      permanent, count, 1'b0, burst);
  endfunction

  // Write responses after the given latency, reads unchanged
  function automatic void slow_writes(int unsigned cycles);
    wr_latency_min = cycles;
    wr_latency_max = cycles;
    note($sformatf("SLOWWRITES %0d %0d", cycle, cycles));
  endfunction

  function automatic void delay_read(bit [30:0] burst, int unsigned cycles);
    read_delays[burst].push_back(cycles);
    if (cycles > read_delay_max) read_delay_max = cycles;
    note($sformatf("DELAY %0d %08x %0d", cycle, burst, cycles));
  endfunction

  function automatic void slow_burst_writes(bit [30:0] burst, int unsigned cycles);
    write_delays[burst] = cycles;
    note($sformatf("SLOWBURSTWRITES %0d %08x %0d", cycle, burst, cycles));
  endfunction

  function automatic void clear_burst_writes();
    write_delays.delete();
    note($sformatf("SLOWBURSTWRITES %0d clear", cycle));
  endfunction

  function automatic void clear_faults();
    faults.delete();
    note($sformatf("FAULTCLEAR %0d", cycle));
  endfunction

  function automatic void add_bus_error(bit [30:0] burst, bit write, bit [1:0] resp, int count);
    bus_error_t entry;
    entry.burst     = burst;
    entry.write     = write;
    entry.resp      = resp;
    entry.remaining = count;
    bus_errors.push_back(entry);
  endfunction

  function automatic bit stored(bit [30:0] burst);
    return mem_data.exists(burst);
  endfunction

  function automatic int unsigned reads_of(bit [30:0] burst);
    return burst_reads.exists(burst) ? burst_reads[burst] : 0;
  endfunction

  function automatic int unsigned writes_of(bit [30:0] burst);
    return burst_writes.exists(burst) ? burst_writes[burst] : 0;
  endfunction

  function automatic bit [511:0] peek_data(bit [30:0] burst);
    return mem_data.exists(burst) ? mem_data[burst] : garbage(burst);
  endfunction

  function automatic bit [127:0] peek_user(bit [30:0] burst);
    return mem_user.exists(burst) ? mem_user[burst] : '0;
  endfunction

  function automatic void dump(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", path));
      return;
    end
    foreach (mem_data[burst])
      $fdisplay(fd, "%08x %s %032x", burst, hex512(mem_data[burst]), mem_user[burst]);
    $fclose(fd);
  endfunction

  // A new threshold starts a new count, as the block's window cannot be seen
  function automatic void set_rh_threshold(int unsigned threshold);
    rh_threshold = threshold;
    act_count.delete();
  endfunction

  function automatic int unsigned rows_over();
    return act_failed.num();
  endfunction

  // ==========================================================================
  // Activation count
  // ==========================================================================

  function automatic void activate(bit [36:0] addr);
    bit [23:0] key = row_key(addr);
    act_seen[key] = 1'b1;
    act_count[key] = act_count.exists(key) ? act_count[key] + 1 : 1;
    if (act_count[key] > act_peak) act_peak = act_count[key];
    if (i_nrr_valid && !o_nrr_ready
        && key == {i_nrr_subch, i_nrr_rank, i_nrr_bank, i_nrr_row})
      fail($sformatf("access to row %06x while its refresh request waits", key));
    if (rh_threshold != 0 && act_count[key] > rh_threshold && !act_failed.exists(key)) begin
      act_failed[key] = 1'b1;
      fail($sformatf("row %06x took %0d activations, threshold %0d", key, act_count[key],
                     rh_threshold));
    end
  endfunction

  always @(posedge i_clk) begin
    bit [23:0] key;
    if (!i_rst_n) begin
      o_nrr_ready <= 1'b0;
    end else begin
      if (i_nrr_valid && o_nrr_ready) begin
        key = {i_nrr_subch, i_nrr_rank, i_nrr_bank, i_nrr_row};
        nrr_count++;
        if (!act_seen.exists(key)) fail($sformatf("refresh request for row %06x never opened", key));
        act_count[key] = 0;
        note($sformatf("NRR %0d %06x", cycle, key));
      end
      if (rh_clear_period != 0 && cycle >= rh_clear_next) begin
        act_count.delete();
        rh_clear_next = cycle + rh_clear_period;
      end
      o_nrr_ready <= !nrr_hold && !draw(nrr_stall_pct);
    end
  end

  // ==========================================================================
  // Write channels
  // ==========================================================================

  always @(posedge i_clk) begin
    bit [36:0] addr;
    bit [7:0]  id;
    bit [30:0] burst;
    bit [1:0]  resp;
    pending_t  entry;
    if (!i_rst_n) begin
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      aw_addr_q.delete();
      aw_id_q.delete();
    end else begin
      if (i_awvalid && o_awready) begin
        if (i_awlen != 0 || i_awsize != 3'd6 || i_awaddr[5:0] != 0)
          fail($sformatf("memory AW %010x len %0d size %0d is not one aligned burst", i_awaddr,
                         i_awlen, i_awsize));
        activate(i_awaddr);
        aw_addr_q.push_back(i_awaddr);
        aw_id_q.push_back(i_awid);
      end
      if (i_wvalid && o_wready) begin
        if (aw_addr_q.size() == 0) begin
          fail("memory W beat ahead of its AW is not supported by the model");
        end else begin
          addr  = aw_addr_q.pop_front();
          id    = aw_id_q.pop_front();
          burst = addr[36:6];
          resp  = RESP_OKAY;
          if (!i_wlast) fail("memory W beat without WLAST");
          if (i_wstrb != '1) fail($sformatf("memory write %08x with strobes %016x", burst, i_wstrb));
          foreach (bus_errors[i]) begin
            if (bus_errors[i].write && bus_errors[i].burst == burst && bus_errors[i].remaining != 0) begin
              resp = bus_errors[i].resp;
              bus_errors[i].remaining--;
              break;
            end
          end
          if (resp == RESP_OKAY) begin
            mem_data[burst] = i_wdata;
            mem_user[burst] = i_wuser;
          end
          if (track_returns) written[burst].push_back('{cycle, i_wdata, i_wuser});
          writes++;
          burst_writes[burst] = burst_writes.exists(burst) ? burst_writes[burst] + 1 : 1;
          note($sformatf("DW %0d %08x %0d %s %032x", cycle, burst, resp, hex512(i_wdata), i_wuser));
          entry.id    = id;
          entry.burst = burst;
          entry.ready = cycle + latency(wr_latency_min, wr_latency_max);
          if (write_delays.exists(burst)) entry.ready = cycle + write_delays[burst];
          if (entry.ready <= wr_id_ready[id]) entry.ready = wr_id_ready[id] + 1;
          wr_id_ready[id] = entry.ready;
          entry.seq = seq++;
          wr_resp_q[entry.seq] = resp;
          wr_pending.push_back(entry);
        end
      end
      o_awready <= !draw(aw_stall_pct);
      // Hold W until its AW has arrived, as a controller may.
      o_wready  <= !draw(w_stall_pct) && (aw_addr_q.size() != 0 || (i_awvalid && o_awready));
    end
  end

  always @(posedge i_clk) begin
    int pick;
    if (!i_rst_n) begin
      o_bvalid <= 1'b0;
      wr_pending.delete();
      wr_resp_q.delete();
      foreach (wr_id_ready[i]) wr_id_ready[i] = 0;
    end else begin
      if (o_bvalid && i_bready) begin
        o_bvalid <= 1'b0;
        if (track_returns) acks[b_burst].push_back(cycle);
      end
      if ((!o_bvalid || i_bready) && !hold_b && !draw(b_gap_pct)) begin
        pick = -1;
        foreach (wr_pending[i])
          if (wr_pending[i].ready <= cycle + 1
              && (pick < 0 || wr_pending[i].ready < wr_pending[pick].ready))
            pick = i;
        if (pick >= 0) begin
          o_bvalid <= 1'b1;
          o_bid    <= wr_pending[pick].id;
          o_bresp  <= wr_resp_q[wr_pending[pick].seq];
          b_burst  <= wr_pending[pick].burst;
          wr_resp_q.delete(wr_pending[pick].seq);
          wr_pending.delete(pick);
        end
      end
    end
  end

  // ==========================================================================
  // Read channels
  // ==========================================================================

  always @(posedge i_clk) begin
    pending_t entry;
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      rd_pending.delete();
      foreach (rd_id_ready[i]) rd_id_ready[i] = 0;
    end else begin
      if (i_arvalid && o_arready) begin
        if (i_arlen != 0 || i_arsize != 3'd6 || i_araddr[5:0] != 0)
          fail($sformatf("memory AR %010x len %0d size %0d is not one aligned burst", i_araddr,
                         i_arlen, i_arsize));
        activate(i_araddr);
        entry.id    = i_arid;
        entry.burst = i_araddr[36:6];
        entry.ready = cycle + latency(rd_latency_min, rd_latency_max);
        if (read_delays.exists(entry.burst) && read_delays[entry.burst].size() != 0)
          entry.ready = cycle + read_delays[entry.burst].pop_front();
        if (entry.ready <= rd_id_ready[i_arid]) entry.ready = rd_id_ready[i_arid] + 1;
        if (track_returns) issues[entry.burst].push_back(cycle);
        rd_id_ready[i_arid] = entry.ready;
        entry.seq = seq++;
        // A read that overlaps a write may return the old burst (Interface 2.5)
        entry.held = read_at_issue;
        entry.data = peek_data(entry.burst);
        entry.user = peek_user(entry.burst);
        rd_pending.push_back(entry);
      end
      o_arready <= !draw(ar_stall_pct);
    end
  end

  always @(posedge i_clk) begin
    int         pick;
    bit [30:0]  burst;
    bit [511:0] data;
    bit [127:0] user;
    bit [511:0] flip_data;
    bit [127:0] flip_user;
    bit [1:0]   resp;
    mcc_pkg::dram_loc_t loc;
    if (!i_rst_n) begin
      o_rvalid <= 1'b0;
    end else begin
      if (o_rvalid && i_rready) o_rvalid <= 1'b0;
      if ((!o_rvalid || i_rready) && !hold_r && !draw(r_gap_pct)) begin
        pick = -1;
        foreach (rd_pending[i])
          if (rd_pending[i].ready <= cycle + 1
              && (pick < 0 || rd_pending[i].ready < rd_pending[pick].ready))
            pick = i;
        if (pick >= 0) begin
          burst     = rd_pending[pick].burst;
          data      = rd_pending[pick].held ? rd_pending[pick].data : peek_data(burst);
          user      = rd_pending[pick].held ? rd_pending[pick].user : peek_user(burst);
          loc       = mcc_pkg::dram_decode({burst, 6'd0});
          flip_data = '0;
          flip_user = '0;
          resp      = RESP_OKAY;

          // device faults
          for (int i = 0; i < faults.size(); i++) begin
            if (faults[i].subch != loc.subch || faults[i].rank != loc.rank) continue;
            if (!faults[i].any_burst && faults[i].burst != burst) continue;
            if (!faults[i].permanent && faults[i].remaining <= 0) continue;
            for (int beat = 0; beat < 16; beat++) begin
              if (faults[i].device < 8)
                flip_data[32*beat+4*faults[i].device+:4] ^= faults[i].pattern[4*beat+:4];
              else
                flip_user[8*beat+4*(faults[i].device-8)+:4] ^= faults[i].pattern[4*beat+:4];
            end
            if (!faults[i].permanent) faults[i].remaining--;
          end
          if (flip_data != '0 || flip_user != '0) faults_applied++;

          // bus errors
          foreach (bus_errors[i]) begin
            if (!bus_errors[i].write && bus_errors[i].burst == burst && bus_errors[i].remaining != 0) begin
              resp = bus_errors[i].resp;
              bus_errors[i].remaining--;
              break;
            end
          end

          reads++;
          burst_reads[burst] = burst_reads.exists(burst) ? burst_reads[burst] + 1 : 1;
          if (track_returns) returns[burst].push_back(cycle);
          note($sformatf("DR %0d %08x %0d %s %032x", cycle, burst, resp, hex512(flip_data),
                         flip_user));
          o_rvalid <= 1'b1;
          o_rid    <= rd_pending[pick].id;
          o_rdata  <= data ^ flip_data;
          o_ruser  <= user ^ flip_user;
          o_rresp  <= resp;
          o_rlast  <= 1'b1;
          rd_pending.delete(pick);
        end
      end
    end
  end

endmodule
