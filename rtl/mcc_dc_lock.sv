// ============================================================================
// mcc_dc_lock.sv : descriptor cache lock grant, demand and statistics
// ============================================================================

module mcc_dc_lock
  import mcc_pkg::*;
#(
  parameter int  ENTRIES = 136,
  parameter int  Q_CNT_W = 3,
  localparam int ENT_W   = $clog2(ENTRIES)
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_clear,
  input  logic [AGE_W-1:0]           i_now,

  // Compare stage
  input  logic                       i_first_pass,
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_req_t                  i_req,  // the segment, operation and age only
  /* verilator lint_on UNUSEDSIGNAL */
  input  desc_t                      i_desc,
  input  logic                       i_host_op,
  input  logic                       i_do_hit,
  input  logic                       i_pref,
  input  logic                       i_promote,
  input  logic                       i_lock_hit,
  input  logic                       i_pf_take,

  // Burst-op queue
  input  logic [Q_CNT_W-1:0]         i_bop_count,
  input  logic                       i_bop_valid,

  // MSHR events of the lock and the operations behind it
  input  logic                       i_append,
  input  logic [ENT_W-1:0]           i_append_id,
  input  logic                       i_alloc,
  input  logic                       i_alloc_locked,
  input  logic [ENT_W-1:0]           i_alloc_id,
  input  logic                       i_lock,
  input  logic                       i_unlock,

  // Lock grant, demand segments and statistics
  output logic                       o_lock_valid,
  output logic [SEG_W-1:0]           o_lock_seg,
  output desc_t                      o_lock_desc,
  output logic                       o_recomp_demand,
  output logic [AGE_W-1:0]           o_recomp_demand_age,
  output logic                       o_demand_valid,
  output logic [SEG_W-1:0]           o_demand_seg,
  output logic                       o_stat_hit,
  output logic                       o_stat_miss,
  output logic                       o_stat_pf_issued,
  output logic                       o_stat_pf_useful,
  output logic                       o_pf_late
);

  // ==========================================================================
  // Lock grant, demand segments and statistics
  // ==========================================================================

  logic                      lock_valid_r;
  logic                      lock_pend_r;
  logic [Q_CNT_W-1:0]        lock_ahead_r;
  logic [Q_CNT_W-1:0]        lock_ahead;
  logic [Q_CNT_W-1:0]        lock_left;
  logic                      lock_grant;
  logic [SEG_W-1:0]          lock_seg_r;
  desc_t                     lock_desc_r;
  logic                      demand_valid_r;
  logic [SEG_W-1:0]          demand_seg_r;
  logic                      stat_hit_r;
  logic                      stat_miss_r;
  logic                      stat_pf_issued_r;
  logic                      stat_pf_useful_r;
  logic                      pf_late_r;

  // Hold the grant until every bop placed ahead of the lock has left the
  // queue. The recompaction drain only sees slots in the burst check.
  assign lock_ahead = i_lock_hit ? i_bop_count : lock_ahead_r;
  assign lock_left  = lock_ahead - Q_CNT_W'(i_bop_valid && lock_ahead != '0);
  assign lock_grant = (i_lock_hit || lock_pend_r) && (lock_left == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lock_valid_r     <= 1'b0;
      lock_pend_r      <= 1'b0;
      lock_ahead_r     <= '0;
      demand_valid_r   <= 1'b0;
      stat_hit_r       <= 1'b0;
      stat_miss_r      <= 1'b0;
      stat_pf_issued_r <= 1'b0;
      stat_pf_useful_r <= 1'b0;
      pf_late_r        <= 1'b0;
    end else begin
      lock_valid_r     <= lock_grant;
      lock_pend_r      <= (i_lock_hit || lock_pend_r) && (lock_left != '0);
      lock_ahead_r     <= lock_left;
      demand_valid_r   <= i_first_pass;
      stat_hit_r       <= i_first_pass && i_do_hit;
      stat_miss_r      <= i_first_pass && !i_do_hit;
      stat_pf_issued_r <= i_pf_take;
      stat_pf_useful_r <= i_first_pass && i_do_hit && i_pref;
      pf_late_r        <= i_promote;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lock_hit) begin
      lock_seg_r  <= i_req.seg;
      lock_desc_r <= i_desc;
    end
    if (i_first_pass) begin
      demand_seg_r <= i_req.seg;
    end
  end

  assign o_lock_valid     = lock_valid_r;
  assign o_lock_seg       = lock_seg_r;
  assign o_lock_desc      = lock_desc_r;
  assign o_demand_valid   = demand_valid_r;
  assign o_demand_seg     = demand_seg_r;
  assign o_stat_hit       = stat_hit_r;
  assign o_stat_miss      = stat_miss_r;
  assign o_stat_pf_issued = stat_pf_issued_r;
  assign o_stat_pf_useful = stat_pf_useful_r;
  assign o_pf_late        = pf_late_r;

  // ==========================================================================
  // Host requests waiting on the recompaction lock
  // ==========================================================================

  // Only requests queued behind the lock operation wait on it, so tracking
  // starts when the lock is queued or taken. One recompaction runs at a time.
  logic                      rd_track_r;
  logic                      rd_locked_r;
  logic [ENT_W-1:0]          rd_entry_r;
  logic                      rd_valid_r;
  logic [AGE_W-1:0]          rd_age_r;
  logic                      rd_lock_queued;
  logic                      rd_lock_direct;
  logic                      rd_demand;

  // Waits are compared, which stored stamps keep in range (age_keep)
  function automatic logic age_older(input logic [AGE_W-1:0] a, input logic [AGE_W-1:0] b);
    logic [AGE_W-1:0] wait_a;
    logic [AGE_W-1:0] wait_b;
    wait_a    = i_now - a;
    wait_b    = i_now - b;
    age_older = (wait_a >= wait_b);
  endfunction

  assign rd_lock_queued = i_append && (i_req.op == OP_RECOMP_LOCK);
  assign rd_lock_direct = i_alloc && i_alloc_locked;
  assign rd_demand      = rd_track_r && i_append && i_host_op
                        && (i_append_id == rd_entry_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      rd_track_r  <= 1'b0;
      rd_locked_r <= 1'b0;
      rd_valid_r  <= 1'b0;
    end else begin
      if (rd_lock_queued || rd_lock_direct) begin
        rd_track_r <= 1'b1;
        rd_valid_r <= 1'b0;
      end else if (i_unlock) begin
        rd_track_r  <= 1'b0;
        rd_locked_r <= 1'b0;
        rd_valid_r  <= 1'b0;
      end else if (rd_demand) begin
        rd_valid_r <= 1'b1;
      end
      if (rd_lock_direct || i_lock) begin
        rd_locked_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_lock_queued) begin
      rd_entry_r <= i_append_id;
    end else if (rd_lock_direct) begin
      rd_entry_r <= i_alloc_id;
    end
    if (rd_demand && (!rd_valid_r || age_older(i_req.age, rd_age_r))) begin
      rd_age_r <= i_req.age;
    end else begin
      rd_age_r <= age_keep(i_now, rd_age_r);
    end
  end

  assign o_recomp_demand     = rd_locked_r && rd_valid_r;
  assign o_recomp_demand_age = rd_age_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_lock : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_lock_hit |-> !lock_pend_r);
`endif

endmodule
