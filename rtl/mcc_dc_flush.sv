// ============================================================================
// mcc_dc_flush.sv : descriptor cache flush sequencer
// ============================================================================

module mcc_dc_flush
  import mcc_pkg::*;
#(
  parameter int SETS    = 256,
  localparam int SET_W  = $clog2(SETS),
  localparam int WAY_W  = $clog2(DESC_WAYS)
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_clear,

  input  logic                            i_flush,
  input  logic                            i_quiesced,
  input  logic [SETS-1:0][DESC_WAYS-1:0]  i_dirty,
  input  logic                            i_pipe_idle,
  input  logic                            i_issue_ok,
  input  logic                            i_taken,
  input  logic                            i_wbq_empty,

  // Recompaction lock granted and installed
  input  logic                            i_recomp_lock,
  input  logic                            i_recomp_done,

  // Write-back of one dirty entry through the pipeline
  output logic                            o_grant,
  output logic [SET_W-1:0]                o_set,
  output logic [WAY_W-1:0]                o_way,

  output logic                            o_active,
  output logic                            o_block,
  output logic                            o_dirty_found,
  output logic                            o_busy,
  output logic                            o_done
);

  typedef enum logic [2:0] {
    F_IDLE    = 3'd0,
    F_QUIESCE = 3'd1,
    F_SCAN    = 3'd2,
    F_ISSUE   = 3'd3,
    F_WAIT    = 3'd4,
    F_WB      = 3'd5,
    F_DONE    = 3'd6
  } flush_state_e;

  flush_state_e     state_r;
  logic             recomp_r;
  logic [SET_W-1:0] set_r;
  logic [WAY_W-1:0] way_r;

  // ==========================================================================
  // Priority encoder over the dirty flops
  // ==========================================================================

  logic [SET_W-1:0] dirty_set;
  logic [WAY_W-1:0] dirty_way;

  always_comb begin
    o_dirty_found = 1'b0;
    dirty_set     = '0;
    for (int s = SETS - 1; s >= 0; s--) begin
      if (i_dirty[s] != '0) begin
        o_dirty_found = 1'b1;
        dirty_set     = SET_W'(s);
      end
    end
    dirty_way = '0;
    for (int w = DESC_WAYS - 1; w >= 0; w--) begin
      if (i_dirty[dirty_set][w]) begin
        dirty_way = WAY_W'(w);
      end
    end
  end

  // ==========================================================================
  // Recompaction in flight
  // ==========================================================================

  // Held from the lock grant to the install, so a lock that misses and
  // waits for its fill is covered as well
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      recomp_r <= 1'b0;
    end else if (i_recomp_lock) begin
      recomp_r <= 1'b1;
    end else if (i_recomp_done) begin
      recomp_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // The write buffer must be empty before a scan, so the data RAM holds every dirty copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      state_r <= F_IDLE;
    end else begin
      case (state_r)
        F_IDLE: begin
          if (i_flush) begin
            state_r <= F_QUIESCE;
          end
        end
        // Wait for a running recompaction to install its descriptor, because
        // it may already have moved lines and o_block would hold the install
        F_QUIESCE: begin
          if (i_quiesced && !recomp_r && !i_recomp_lock) begin
            state_r <= F_SCAN;
          end
        end
        F_SCAN: begin
          if (i_pipe_idle) begin
            state_r <= o_dirty_found ? F_ISSUE : F_WB;
          end
        end
        F_ISSUE: begin
          if (o_grant && i_taken) begin
            state_r <= F_WAIT;
          end
        end
        F_WAIT: begin
          state_r <= F_SCAN;
        end
        F_WB: begin
          if (i_wbq_empty) begin
            state_r <= F_DONE;
          end
        end
        default: begin
          state_r <= F_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == F_SCAN) begin
      set_r <= dirty_set;
      way_r <= dirty_way;
    end
  end

  assign o_grant  = (state_r == F_ISSUE) && i_issue_ok;
  assign o_set    = set_r;
  assign o_way    = way_r;
  assign o_active = (state_r != F_IDLE);
  assign o_block  = (state_r != F_IDLE) && (state_r != F_QUIESCE);
  assign o_busy   = (state_r != F_IDLE);
  assign o_done   = (state_r == F_DONE);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_done_clean : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_done |-> !o_dirty_found);
  a_done_no_recomp : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_done |-> !recomp_r);
  a_no_lock_under_block : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    o_block |-> !i_recomp_lock);
  a_recomp_single : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_recomp_lock |-> !recomp_r);
  a_issue_dirty : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    state_r == F_ISSUE |-> i_dirty[set_r][way_r]);
`endif

endmodule
