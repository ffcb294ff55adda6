// ============================================================================
// mcc_rh_table.sv : space-saving table update pipeline
// ============================================================================

module mcc_rh_table #(
  parameter int BANK_W  = 7,
  parameter int ROW_W   = 17,
  parameter int ENTRIES = 64,
  parameter int COUNT_W = 16,
  localparam int BANKS   = 1 << BANK_W,
  localparam int ENTRY_W = 1 + ROW_W + COUNT_W,
  localparam int TABLE_W = ENTRIES * ENTRY_W + COUNT_W
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // Window threshold (at least one) and threshold minus one
  input  logic [COUNT_W-1:0]       i_threshold,
  input  logic [COUNT_W-1:0]       i_near_level,
  input  logic                     i_clear,

  // Issued accesses
  input  logic                     i_valid,
  input  logic [BANK_W-1:0]        i_bank,
  input  logic [ROW_W-1:0]         i_row,

  // Accesses not yet visible in o_near or the request queue
  output logic                     o_s1_valid,
  output logic [BANK_W-1:0]        o_s1_bank,
  output logic                     o_s2_valid,
  output logic [BANK_W-1:0]        o_s2_bank,
  output logic [BANKS-1:0]         o_near,

  // Row that reached the threshold
  output logic                     o_req_valid,
  output logic [BANK_W-1:0]        o_req_bank,
  output logic [ROW_W-1:0]         o_req_row,

  // Table after each update
  output logic                     o_obs_valid,
  output logic [BANK_W-1:0]        o_obs_bank,
  output logic [ROW_W-1:0]         o_obs_row,
  output logic [COUNT_W:0]         o_obs_estimate,
  output logic [TABLE_W-1:0]       o_obs_table
);

  typedef struct packed {
    logic               valid;
    logic [ROW_W-1:0]   row;
    logic [COUNT_W-1:0] count;
  } entry_t;

  typedef struct packed {
    entry_t [ENTRIES-1:0] entry;
    logic [COUNT_W-1:0]   spill;
  } table_t;

  // ==========================================================================
  // Stage 1: bank read and forward
  // ==========================================================================

  logic                 s1_valid_r;
  logic [BANK_W-1:0]    s1_bank_r;
  logic [ROW_W-1:0]     s1_row_r;
  table_t               ram_rdata;
  table_t               new_table;
  logic                 s2_valid_r;
  logic [BANK_W-1:0]    s2_bank_r;
  logic [ROW_W-1:0]     s2_row_r;

  logic [BANKS-1:0]     bank_live_r;
  logic                 fwd_valid_r;
  logic [BANK_W-1:0]    fwd_bank_r;
  table_t               fwd_table_r;

  mcc_ram_1r1w #(
    .DEPTH (BANKS),
    .WIDTH (TABLE_W)
  ) u_ram (
    .i_clk   (i_clk),
    .i_we    (s2_valid_r),
    .i_waddr (s2_bank_r),
    .i_wdata (new_table),
    .i_re    (i_valid),
    .i_raddr (i_bank),
    .o_rdata (ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_bank_r <= i_bank;
      s1_row_r  <= i_row;
    end
  end

  // The write from two accesses back lands in the cycle of this bank's
  // read and is missed by it, so it is taken from the forward register.
  // The access right before never shares the bank (the issue check spaces
  // same-bank accesses by two cycles).
  table_t               s1_table;
  logic [ENTRIES-1:0]   s1_match;
  logic [ENTRIES-1:0]   s1_free;
  logic [ENTRIES-1:0]   s1_low;

  always_comb begin
    if (fwd_valid_r && fwd_bank_r == s1_bank_r) begin
      s1_table = fwd_table_r;
    end else if (bank_live_r[s1_bank_r]) begin
      s1_table = ram_rdata;
    end else begin
      s1_table = '0;
    end
    for (int k = 0; k < ENTRIES; k++) begin
      s1_match[k] = s1_table.entry[k].valid && (s1_table.entry[k].row == s1_row_r);
      s1_free[k]  = !s1_table.entry[k].valid;
      s1_low[k]   = s1_table.entry[k].valid && (s1_table.entry[k].count <= s1_table.spill);
    end
  end

  // ==========================================================================
  // Stage 2: count, replace, decide
  // ==========================================================================

  table_t               s2_table_r;
  logic [ENTRIES-1:0]   s2_match_r;
  logic [ENTRIES-1:0]   s2_free_r;
  logic [ENTRIES-1:0]   s2_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_bank_r  <= s1_bank_r;
      s2_row_r   <= s1_row_r;
      s2_table_r <= s1_table;
      s2_match_r <= s1_match;
      s2_free_r  <= s1_free;
      s2_low_r   <= s1_low;
    end
  end

  function automatic logic [ENTRIES-1:0] first_one(input logic [ENTRIES-1:0] bits);
    first_one = bits & (~bits + 1'b1);
  endfunction

  logic                 hit;
  logic [COUNT_W-1:0]   hit_count;
  logic [ENTRIES-1:0]   victim;
  logic                 has_victim;
  logic [COUNT_W:0]     estimate;
  logic                 reach;
  logic [COUNT_W-1:0]   stored;
  logic                 near_set;

  always_comb begin
    hit       = (s2_match_r != '0);
    hit_count = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      hit_count |= s2_match_r[k] ? s2_table_r.entry[k].count : '0;
    end
    victim     = (s2_free_r != '0) ? first_one(s2_free_r) : first_one(s2_low_r);
    has_victim = (victim != '0);
    estimate   = hit ? {1'b0, hit_count} + 1'b1 : {1'b0, s2_table_r.spill} + 1'b1;
    reach      = (estimate >= {1'b0, i_threshold});
    stored     = reach ? '0 : estimate[COUNT_W-1:0];
  end

  // A row that reaches the threshold restarts at zero at once, because it is
  // held until its refresh is accepted. The spill value never reaches the
  // threshold: at threshold minus one every entry is at or below it, so a
  // new row always replaces one, enters at the threshold and is refreshed.
  always_comb begin
    new_table = s2_table_r;
    for (int k = 0; k < ENTRIES; k++) begin
      if (hit && s2_match_r[k]) begin
        new_table.entry[k].count = stored;
      end else if (!hit && victim[k]) begin
        new_table.entry[k].valid = 1'b1;
        new_table.entry[k].row   = s2_row_r;
        new_table.entry[k].count = stored;
      end
    end
    if (!hit && !has_victim) begin
      new_table.spill = estimate[COUNT_W-1:0];
    end
    near_set = (estimate >= {1'b0, i_near_level}) || (new_table.spill >= i_near_level);
  end

  // ==========================================================================
  // Write back, forward and near flags
  // ==========================================================================

  logic [BANKS-1:0] near_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_live_r <= '0;
      near_r      <= '0;
      fwd_valid_r <= 1'b0;
    end else if (i_clear) begin
      bank_live_r <= '0;
      near_r      <= '0;
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= s2_valid_r;
      if (s2_valid_r) begin
        bank_live_r[s2_bank_r] <= 1'b1;
        if (near_set) begin
          near_r[s2_bank_r] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      fwd_bank_r  <= s2_bank_r;
      fwd_table_r <= new_table;
    end
  end

  assign o_s1_valid = s1_valid_r;
  assign o_s1_bank  = s1_bank_r;
  assign o_s2_valid = s2_valid_r;
  assign o_s2_bank  = s2_bank_r;
  assign o_near     = near_r;

  assign o_req_valid = s2_valid_r && reach;
  assign o_req_bank  = s2_bank_r;
  assign o_req_row   = s2_row_r;

  assign o_obs_valid    = s2_valid_r;
  assign o_obs_bank     = s2_bank_r;
  assign o_obs_row      = s2_row_r;
  assign o_obs_estimate = estimate;
  assign o_obs_table    = new_table;

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // Stage 2 flags follow from its table and row, and a table never holds a
  // row twice. Simulation checks each table as it is written; the proofs
  // check every stored table, because induction starts from any state.
`ifndef SYNTHESIS
  `define MCC_RH_TABLE_INVARIANTS
`endif
`ifdef FORMAL
  `define MCC_RH_TABLE_INVARIANTS
`endif

`ifdef MCC_RH_TABLE_INVARIANTS
  function automatic logic rows_unique(input entry_t [ENTRIES-1:0] entries);
    rows_unique = 1'b1;
    for (int k = 0; k < ENTRIES; k++) begin
      for (int m = k + 1; m < ENTRIES; m++) begin
        if (entries[k].valid && entries[m].valid && entries[k].row == entries[m].row) begin
          rows_unique = 1'b0;
        end
      end
    end
  endfunction

  logic s2_flags_ok;
  logic new_rows_unique;

  always_comb begin
    s2_flags_ok = 1'b1;
    for (int k = 0; k < ENTRIES; k++) begin
      if (s2_match_r[k] != (s2_table_r.entry[k].valid && s2_table_r.entry[k].row == s2_row_r)
          || s2_free_r[k] != !s2_table_r.entry[k].valid
          || s2_low_r[k] != (s2_table_r.entry[k].valid
                             && s2_table_r.entry[k].count <= s2_table_r.spill)) begin
        s2_flags_ok = 1'b0;
      end
    end
    new_rows_unique = rows_unique(new_table.entry);
  end
`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_estimate_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> estimate <= {1'b0, i_threshold});

  a_one_match : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> $onehot0(s2_match_r));

  a_spill_below : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> new_table.spill < i_threshold);

  a_no_back_to_back : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && s1_valid_r) |-> i_bank != s1_bank_r);

  a_clear_drained : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> !i_valid && !s1_valid_r && !s2_valid_r);

  a_stage_banks : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> !(s1_valid_r && s1_bank_r == s2_bank_r)
                   && !(fwd_valid_r && fwd_bank_r == s2_bank_r));

  a_stage2_flags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> s2_flags_ok);

  a_rows_unique : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> new_rows_unique);

`ifndef MCC_RAM_MACROS
  a_forward_current : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_valid_r |-> bank_live_r[fwd_bank_r] && fwd_table_r == u_ram.g_flops.mem[fwd_bank_r]);

  a_read_current : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && bank_live_r[s1_bank_r] && !(fwd_valid_r && fwd_bank_r == s1_bank_r)
    |-> ram_rdata == u_ram.g_flops.mem[s1_bank_r]);

  a_stage2_current : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> s2_table_r == (bank_live_r[s2_bank_r] ? u_ram.g_flops.mem[s2_bank_r] : '0));
`endif
`endif

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (s2_valid_r) begin
        assert (!(s1_valid_r && s1_bank_r == s2_bank_r));
        assert (!(fwd_valid_r && fwd_bank_r == s2_bank_r));
        assert (s2_flags_ok);
        assert (s2_table_r == (bank_live_r[s2_bank_r] ? u_ram.g_flops.mem[s2_bank_r] : '0));
      end
      if (fwd_valid_r) begin
        assert (bank_live_r[fwd_bank_r] && fwd_table_r == u_ram.g_flops.mem[fwd_bank_r]);
      end
      if (s1_valid_r && bank_live_r[s1_bank_r] && !(fwd_valid_r && fwd_bank_r == s1_bank_r)) begin
        assert (ram_rdata == u_ram.g_flops.mem[s1_bank_r]);
      end
      for (int b = 0; b < BANKS; b++) begin
        table_t stored;
        stored = u_ram.g_flops.mem[b];
        if (bank_live_r[b]) begin
          assert (rows_unique(stored.entry));
        end
      end
    end
  end
`endif
`undef MCC_RH_TABLE_INVARIANTS

endmodule
