// ============================================================================
// mcc_tp_sched.sv : tracker pool offer to the descriptor pipeline
// ============================================================================

module mcc_tp_sched
  import mcc_pkg::*;
  import mcc_tp_pkg::*;
#(
    parameter  int TRACKERS = 128,
    localparam int HSLOT_W  = $clog2(TRACKERS)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_now,

    // Slot state
    input slot_phase_e [TRACKERS-1:0]                  i_phase,
    input logic        [TRACKERS-1:0]                  i_blocked,
    input pipe_op_e    [TRACKERS-1:0]                  i_op,
    input logic        [TRACKERS-1:0][            2:0] i_code,
    input logic        [TRACKERS-1:0][     GRAN_W-1:0] i_size,
    input logic        [TRACKERS-1:0][      AGE_W-1:0] i_age,
    input logic        [TRACKERS-1:0]                  i_retry,
    input logic        [TRACKERS-1:0][LINE_ADDR_W-1:0] i_line_addr,

    // Request allocated this cycle, offered at once when nothing waits
    input logic                   i_alloc,
    input logic                   i_alloc_write,
    input logic                   i_alloc_partial,
    input logic [LINE_ADDR_W-1:0] i_alloc_line,
    input logic [    HSLOT_W-1:0] i_alloc_slot,
    input logic                   i_conflict,

    // Oldest queued slot and oldest queued read, by allocation order
    output logic [TRACKERS-1:0] o_queue_cand,
    output logic [TRACKERS-1:0] o_queue_read,
    input  logic                i_pick_valid,
    input  logic [ HSLOT_W-1:0] i_pick_idx,
    input  logic                i_read_valid,
    input  logic [ HSLOT_W-1:0] i_read_idx,

    // Take of the held pick and the direct offer
    output logic               o_take,
    output logic [HSLOT_W-1:0] o_take_slot,
    output logic               o_alloc_direct,

    // Descriptor pipeline requests
    output logic      o_pipe_valid,
    input  logic      i_pipe_ready,
    output pipe_req_t o_pipe_req,
    input  logic      i_write_room
);

  // Consecutive reads picked ahead of refused writes
  localparam int READ_FIRST_MAX = 8;
  localparam int READ_FIRST_W = $clog2(READ_FIRST_MAX + 1);

  logic      [    TRACKERS-1:0] queue_write;
  logic                         read_first;
  logic                         refused_r;
  logic                         pipe_first_r;
  logic                         pipe_room_op;
  logic      [READ_FIRST_W-1:0] read_first_cnt_r;
  logic                         sched_valid_r;
  logic      [     HSLOT_W-1:0] sched_idx_r;
  logic                         sched_tree_valid;
  logic      [     HSLOT_W-1:0] sched_tree_idx;
  logic                         sched_load;
  logic                         sched_swap;
  logic                         sched_room_op;
  logic                         sched_ok;
  logic                         alloc_read;
  logic                         read_ahead;
  logic                         ahead_r;
  logic                         pipe_free;
  logic                         pipe_take;
  pipe_req_t                    sched_req;

  // Writes need room in the pipeline's write buffer and free queue, reads and
  // first passes of partial writes do not
  function automatic logic needs_room(input pipe_op_e op);
    needs_room = (op == OP_WRITE || op == OP_PWRITE);
  endfunction

  // ==========================================================================
  // Candidates
  // ==========================================================================

  // The held pick is left out of the select so that its successor is ready
  // when it is taken
  for (genvar s = 0; s < TRACKERS; s++) begin : g_queue
    assign o_queue_cand[s] = (i_phase[s] == PH_QUEUE) && !i_blocked[s]
                          && !(sched_valid_r && sched_idx_r == HSLOT_W'(s));
    assign o_queue_read[s] = o_queue_cand[s] && !needs_room(i_op[s]);
    assign queue_write[s] = o_queue_cand[s] && needs_room(i_op[s]);
  end

  // A held write is offered only while the pipeline shows room for it
  assign sched_room_op = needs_room(i_op[sched_idx_r]);
  assign sched_ok      = sched_valid_r && (!sched_room_op || i_write_room);
  assign pipe_free     = !o_pipe_valid || i_pipe_ready;

  // A read allocated now goes to the pipeline at once when no read is held or
  // queued. It also goes ahead of a held write that has room, though not
  // twice in a row, so a read is not delayed by the write offers of a busy
  // buffer. Reads never pass older reads this way.
  assign alloc_read = i_alloc && (!i_alloc_write || i_alloc_partial) && !i_conflict;
  assign read_ahead = sched_valid_r && sched_room_op && (!i_write_room || !ahead_r);
  assign o_alloc_direct = alloc_read && pipe_free && !i_read_valid
                       && (!sched_valid_r || read_ahead);
  assign pipe_take = sched_ok && pipe_free && !o_alloc_direct;
  assign o_take = pipe_take;
  assign o_take_slot = sched_idx_r;

  // ==========================================================================
  // Held pick
  // ==========================================================================

  // Read first: while no room is shown, the oldest queued read goes ahead of
  // older writes, and a held write gives way to it. Once the pipeline has
  // refused the last write offered, for a busier requester, the oldest read
  // also goes first, at most READ_FIRST_MAX times in a row while a write waits.
  // Requests of one line still wait for each other in the line check.
  assign pipe_room_op = needs_room(o_pipe_req.op);
  assign read_first = i_read_valid
                   && (!i_write_room || (refused_r && read_first_cnt_r != READ_FIRST_W'(READ_FIRST_MAX)));
  assign sched_swap = read_first && sched_valid_r && sched_room_op && !pipe_take;
  assign sched_load = !sched_valid_r || pipe_take || sched_swap;
  assign sched_tree_valid = i_pick_valid;
  assign sched_tree_idx = read_first ? i_read_idx : i_pick_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_valid_r <= 1'b0;
      sched_idx_r   <= '0;
    end else if (sched_load) begin
      sched_valid_r <= sched_tree_valid;
      sched_idx_r   <= sched_tree_idx;
    end
  end

  // The refusal flag clears when a write is taken in the first cycle of its offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_first_r     <= 1'b0;
      refused_r        <= 1'b0;
      read_first_cnt_r <= '0;
    end else begin
      pipe_first_r <= pipe_free;
      if (o_pipe_valid && pipe_room_op) begin
        refused_r <= !i_pipe_ready || (refused_r && !pipe_first_r);
      end
      if (pipe_take && sched_room_op) begin
        read_first_cnt_r <= '0;
      end else if (sched_load && read_first && (sched_swap || queue_write != '0)
                   && read_first_cnt_r != READ_FIRST_W'(READ_FIRST_MAX)) begin
        read_first_cnt_r <= read_first_cnt_r + 1'b1;
      end
    end
  end

  // Set when a read went ahead of a held write that had room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= 1'b0;
    end else if (pipe_take) begin
      ahead_r <= 1'b0;
    end else if (o_alloc_direct && sched_valid_r && i_write_room) begin
      ahead_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Request
  // ==========================================================================

  always_comb begin
    sched_req       = '0;
    sched_req.op    = i_op[sched_idx_r];
    sched_req.slot  = SLOT_W'(sched_idx_r);
    sched_req.seg   = i_line_addr[sched_idx_r][LINE_ADDR_W-1:LINE_IDX_W];
    sched_req.line  = i_line_addr[sched_idx_r][LINE_IDX_W-1:0];
    sched_req.code  = i_code[sched_idx_r];
    sched_req.size  = i_size[sched_idx_r];
    sched_req.age   = i_age[sched_idx_r];
    sched_req.retry = i_retry[sched_idx_r];
    if (!pipe_take) begin
      sched_req.op = i_alloc_write ? OP_PREAD : OP_READ;
      sched_req.slot = SLOT_W'(i_alloc_slot);
      sched_req.seg = i_alloc_line[LINE_ADDR_W-1:LINE_IDX_W];
      sched_req.line = i_alloc_line[LINE_IDX_W-1:0];
      sched_req.code = '0;
      sched_req.size = '0;
      sched_req.age = i_now;
      sched_req.retry = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pipe_valid <= 1'b0;
    end else if (pipe_free) begin
      o_pipe_valid <= pipe_take || o_alloc_direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_take || o_alloc_direct) begin
      o_pipe_req <= sched_req;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pipe_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pipe_valid && !i_pipe_ready |=> o_pipe_valid && $stable(
      o_pipe_req
  ));

  // A new offer shows a kept stamp, one register past the tracker's. The
  // descriptor cache keeps it from then on while the offer waits.
  logic pipe_held_r;

  always_ff @(posedge i_clk) begin
    pipe_held_r <= i_rst_n && o_pipe_valid && !i_pipe_ready;
  end

  a_pipe_age_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_pipe_valid && !pipe_held_r) |-> AGE_W'(i_now - o_pipe_req.age) <= AGE_W'(AGE_CLAMP + 1));
  a_sched_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_valid_r |-> i_phase[sched_idx_r] == PH_QUEUE && !i_blocked[sched_idx_r]);
  a_sched_swap_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_swap |-> i_read_valid && !needs_room(
      i_op[i_read_idx]
  ));
  a_read_first_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(read_first_cnt_r) <= READ_FIRST_MAX);
  a_write_room_shown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_take && sched_room_op |-> i_write_room);
  a_direct_not_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_direct |-> !(i_alloc_write && !i_alloc_partial));
`endif

endmodule
