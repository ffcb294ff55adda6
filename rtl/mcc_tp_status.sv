// ============================================================================
// mcc_tp_status.sv : tracker pool segment, flush and wait status
// ============================================================================

module mcc_tp_status
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int ENTRIES  = TRACKERS + RESERVED_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot state
    input slot_phase_e [TRACKERS-1:0]               i_phase,
    input logic        [TRACKERS-1:0]               i_busy,
    input logic        [TRACKERS-1:0]               i_write,
    input logic        [TRACKERS-1:0]               i_retry,
    input logic        [TRACKERS-1:0]               i_parked,
    input logic        [TRACKERS-1:0]               i_seg_match,  // segment is i_seg_query
    input logic        [TRACKERS-1:0][   AGE_W-1:0] i_age,
    input logic        [TRACKERS-1:0]               i_blocked,
    input logic        [TRACKERS-1:0][TRACKERS-1:0] i_wait,

    // Burst check and result taken this cycle
    input logic [ENTRIES-1:0] i_hold,
    input logic               i_bop_valid,
    input logic [ SLOT_W-1:0] i_bop_slot,
    input logic [  SEG_W-1:0] i_bop_seg,
    input logic               i_bop_access, // host read or write result

    // Outputs of the unit that are idle conditions
    input logic             i_pipe_valid,
    input logic             i_pipe_retry,
    input logic [SEG_W-1:0] i_pipe_seg,
    input logic             i_ds_valid,
    input logic             i_grp_valid,

    // Space manager query
    input  logic [SEG_W-1:0] i_seg_query,
    output logic             o_seg_busy,
    output logic             o_seg_demand,

    // Host slots behind a parked write, and the oldest of them and of the
    // slots behind a scrub rewrite, by allocation order
    output logic [TRACKERS-1:0] o_park_waiter,
    input  logic                i_park_pick_valid,
    input  logic [TRACKERS-1:0] i_park_pick,         // one-hot
    input  logic                i_scrub_pick_valid,
    input  logic [TRACKERS-1:0] i_scrub_pick,        // one-hot

    // Oldest host slot waiting on background work
    output logic             o_park_wait,
    output logic [AGE_W-1:0] o_park_wait_age,
    output logic             o_scrub_wait,
    output logic [AGE_W-1:0] o_scrub_wait_age,

    // Flush and init support
    output logic o_idle,
    output logic o_quiesced,
    output logic o_init_quiet
);

  logic [TRACKERS-1:0] seg_hit;
  logic [TRACKERS-1:0] seg_read;
  logic [TRACKERS-1:0] quiet;
  logic [TRACKERS-1:0] stalled_vec;
  logic                seg_busy_r;
  logic                seg_demand_r;
  logic                idle_r;
  logic                quiesced_r;
  logic [TRACKERS-1:0] init_quiet;
  logic                init_quiet_r;

  // ==========================================================================
  // Segment query
  // ==========================================================================

  // A bop taken in the query cycle counts, so a burst can never be taken
  // unseen between two queries. A write queued again by an unpark counts until
  // the pipeline has taken it, so a recompaction can let it merge into its
  // lock before the install.
  logic                pipe_retry_hit;

  assign pipe_retry_hit = i_pipe_valid && i_pipe_retry && (i_pipe_seg == i_seg_query);

  // Scrub entry segment. A scrub rewrite holds its burst from its read to
  // its write, so a recompaction must not read or repack the segment until
  // the entry is released. The bop of the query cycle counts as well.
  localparam int SCRUB_ENTRY = TRACKERS + RSV_SCRUB;

  logic             scrub_bop;
  logic [SEG_W-1:0] scrub_seg_r;
  logic             scrub_hit;

  assign scrub_bop = i_bop_valid && (i_bop_slot == SLOT_W'(SCRUB_ENTRY));
  assign scrub_hit = (i_hold[SCRUB_ENTRY] && (scrub_seg_r == i_seg_query))
                  || (scrub_bop && (i_bop_seg == i_seg_query));

  always_ff @(posedge i_clk) begin
    if (scrub_bop) begin
      scrub_seg_r <= i_bop_seg;
    end
  end

  for (genvar s = 0; s < TRACKERS; s++) begin : g_seg
    assign seg_hit[s] = i_seg_match[s]
                     && (i_hold[s] || i_phase[s] == PH_GROUP || i_retry[s]
                      || (i_bop_access && i_bop_slot == SLOT_W'(s)));
  end

  // Reads of the queried segment before or in the descriptor pipeline
  for (genvar s = 0; s < TRACKERS; s++) begin : g_seg_read
    assign seg_read[s] = i_seg_match[s] && !i_write[s]
                      && (i_phase[s] == PH_QUEUE || i_phase[s] == PH_PIPE);
  end

  // ==========================================================================
  // Flush status
  // ==========================================================================

  // Flush may proceed past parked writes, slots waiting in the line check
  // behind them, and reads that only wait for the host to take R
  for (genvar s = 0; s < TRACKERS; s++) begin : g_quiet
    assign stalled_vec[s] = i_blocked[s] && (i_phase[s] == PH_QUEUE || i_phase[s] == PH_COMPRESS);
    assign quiet[s]       = (i_phase[s] == PH_FREE) || i_parked[s] || (i_phase[s] == PH_SEND)
                         || (stalled_vec[s] && ((i_wait[s] & ~(i_parked | stalled_vec)) == '0));
  end

  // Init may also pass lines that are carried out and wait only for their
  // response, because the lines it answers NOT_INIT take that way at once
  for (genvar s = 0; s < TRACKERS; s++) begin : g_init_quiet
    assign init_quiet[s] = quiet[s] || (i_phase[s] inside {PH_ZERO, PH_DONE, PH_TAKE});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_quiet_r <= 1'b0;
    end else begin
      init_quiet_r <= (init_quiet == '1) && (i_hold[ENTRIES-1:TRACKERS] == '0);
    end
  end

  assign o_init_quiet = init_quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_busy_r   <= 1'b0;
      seg_demand_r <= 1'b0;
      idle_r       <= 1'b0;
      quiesced_r   <= 1'b0;
    end else begin
      seg_busy_r <= (seg_hit != '0) || pipe_retry_hit || scrub_hit;
      seg_demand_r <= (seg_read != '0);
      idle_r <= (i_busy == '0) && (i_hold == '0) && !i_pipe_valid && !i_ds_valid && !i_grp_valid;
      quiesced_r <= (quiet == '1) && (i_hold[ENTRIES-1:TRACKERS] == '0);
    end
  end

  assign o_seg_busy   = seg_busy_r;
  assign o_seg_demand = seg_demand_r;
  assign o_idle       = idle_r;
  assign o_quiesced   = quiesced_r;

  // ==========================================================================
  // Background waits
  // ==========================================================================

  // Background work a host slot waits on: the recompaction its parked write
  // waits for, or a scrub rewrite that holds its burst
  for (genvar s = 0; s < TRACKERS; s++) begin : g_bg_wait
    assign o_park_waiter[s] = stalled_vec[s] && ((i_wait[s] & i_parked) != '0);
  end

  logic             park_wait_r;
  logic [AGE_W-1:0] park_wait_age_r;
  logic             scrub_wait_r;
  logic [AGE_W-1:0] scrub_wait_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_wait_r  <= 1'b0;
      scrub_wait_r <= 1'b0;
    end else begin
      park_wait_r  <= i_park_pick_valid;
      scrub_wait_r <= i_scrub_pick_valid;
    end
  end

  // The ages are selected by the one-hot picks, not by their indexes, which
  // would add an encoder and a decoder to the path from the slot phases. With
  // no pick the first slot's age is taken, as an index of zero would.
  logic [AGE_W-1:0] park_age_nxt;
  logic [AGE_W-1:0] scrub_age_nxt;

  always_comb begin
    park_age_nxt  = i_park_pick_valid ? '0 : i_age[0];
    scrub_age_nxt = i_scrub_pick_valid ? '0 : i_age[0];
    for (int s = 0; s < TRACKERS; s++) begin
      park_age_nxt  = park_age_nxt | ({AGE_W{i_park_pick[s]}} & i_age[s]);
      scrub_age_nxt = scrub_age_nxt | ({AGE_W{i_scrub_pick[s]}} & i_age[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    park_wait_age_r  <= park_age_nxt;
    scrub_wait_age_r <= scrub_age_nxt;
  end

  assign o_park_wait      = park_wait_r;
  assign o_park_wait_age  = park_wait_age_r;
  assign o_scrub_wait     = scrub_wait_r;
  assign o_scrub_wait_age = scrub_wait_age_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A held scrub rewrite keeps its segment busy for the recompaction
  a_park_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_park_pick
  ) && $onehot0(
      i_scrub_pick
  ) && i_park_pick_valid == (i_park_pick != '0) && i_scrub_pick_valid == (i_scrub_pick != '0));
  a_scrub_seg_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold[SCRUB_ENTRY] && scrub_seg_r == i_seg_query |=> o_seg_busy);
`endif

endmodule
