// ============================================================================
// mcc_tb_progress.sv : slot progress check while the memory port is idle
// ============================================================================

module mcc_tb_progress
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
  parameter int TRACKERS = 128,
  parameter int BOUND    = 512
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,

  // Tracker pool state
  input  logic [TRACKERS-1:0][3:0]              i_phase,
  input  logic [TRACKERS-1:0]                   i_line_blocked,
  input  logic [TRACKERS-1:0][LINE_ADDR_W-1:0]  i_line_addr,

  // Free stack top on offer to the descriptor pipeline
  input  logic                                  i_stack_top,

  // Memory port
  input  logic                                  i_awvalid,
  input  logic                                  i_awready,
  input  logic                                  i_wvalid,
  input  logic                                  i_bvalid,
  input  logic                                  i_bready,
  input  logic                                  i_arvalid,
  input  logic                                  i_arready,
  input  logic                                  i_rvalid,
  input  logic                                  i_rready,
  input  logic                                  i_rlast,
  input  logic                                  i_nrr_valid
);

  localparam int COUNT_W = $clog2(BOUND + 2);

  // ==========================================================================
  // Memory port idle
  // ==========================================================================

  int unsigned reads_open;
  int unsigned writes_open;
  logic        port_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open  <= reads_open + (i_arvalid && i_arready) - (i_rvalid && i_rready && i_rlast);
      writes_open <= writes_open + (i_awvalid && i_awready) - (i_bvalid && i_bready);
    end
  end

  assign port_idle = !i_arvalid && !i_awvalid && !i_wvalid && !i_nrr_valid
                  && (reads_open == 0) && (writes_open == 0);

  // ==========================================================================
  // Time in one phase
  // ==========================================================================

  // Waits with no bound of their own: a free slot, read data held for the
  // host, a line held by an older slot, and a park with no chunk to take.
  // The count stops one past the bound, so each stall is reported once.
  logic [TRACKERS-1:0]              may_wait;
  logic [TRACKERS-1:0][COUNT_W-1:0] still_r;
  logic [TRACKERS-1:0][3:0]         phase_r;

  for (genvar s = 0; s < TRACKERS; s++) begin : g_slot
    assign may_wait[s] = (i_phase[s] == PH_FREE) || (i_phase[s] == PH_SEND)
                      || (i_phase[s] == PH_QUEUE && i_line_blocked[s])
                      || (i_phase[s] == PH_PARK && !i_stack_top);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        phase_r[s] <= PH_FREE;
        still_r[s] <= '0;
      end else begin
        phase_r[s] <= i_phase[s];
        if (i_phase[s] != phase_r[s] || !port_idle || may_wait[s]) begin
          still_r[s] <= '0;
        end else if (still_r[s] <= COUNT_W'(BOUND)) begin
          still_r[s] <= still_r[s] + 1'b1;
        end
      end
    end

    a_slot_progress : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      still_r[s] != COUNT_W'(BOUND))
    else $error("slot %0d stuck in phase %0d for %0d cycles with the memory port idle (line %h)",
                s, i_phase[s], BOUND, i_line_addr[s]);
  end

endmodule
