// ============================================================================
// mcc_dc_pkg.sv : descriptor cache pipeline types and way choice
// ============================================================================

package mcc_dc_pkg;

  import mcc_pkg::*;

  localparam int DC_WAY_W = $clog2(DESC_WAYS);

  // Source of a compare-stage operation
  typedef enum logic [2:0] {
    SRC_REQ     = 3'd0,
    SRC_BG      = 3'd1,
    SRC_REPLAY  = 3'd2,
    SRC_FLUSH   = 3'd3,
    SRC_PROMOTE = 3'd4,
    SRC_MARK    = 3'd5
  } src_e;

  // Segments that the arbitration stage may look up in the write buffer, one
  // per grant: mark, flush, replay, held miss, two background ports, tracker pool
  localparam int DC_LOOK_SRCS = 7;
  localparam int LOOK_MARK    = 0;
  localparam int LOOK_FLUSH   = 1;
  localparam int LOOK_REPLAY  = 2;
  localparam int LOOK_PROMOTE = 3;
  localparam int LOOK_BG      = 4;
  localparam int LOOK_REQ     = 6;

  // Fill queue entry
  typedef struct packed {
    logic                 pf;
    logic [TAG_IDX_W-1:0] id;
    logic                 bad;
    desc_t                desc;
  } fill_t;

  function automatic logic [DC_WAY_W-1:0] first_way(input logic [DESC_WAYS-1:0] mask);
    first_way = '0;
    for (int w = DESC_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        first_way = DC_WAY_W'(w);
      end
    end
  endfunction

  // Tree pseudo-LRU: node 0 is the root, node 1+h the halves, node 3+q the quarters
  function automatic logic [DC_WAY_W-1:0] plru_way(input logic [DESC_WAYS-2:0] bits);
    logic       half;
    logic       quarter;
    half     = bits[0];
    quarter  = bits[1 + int'(half)];
    plru_way = {half, quarter, bits[3 + int'({half, quarter})]};
  endfunction

  function automatic logic [DC_WAY_W-1:0] pick_victim(input logic [DESC_WAYS-1:0] allowed,
                                                      input logic [DESC_WAYS-1:0] valid,
                                                      input logic [DESC_WAYS-2:0] bits);
    logic [DC_WAY_W-1:0] lru;
    lru = plru_way(bits);
    if ((allowed & ~valid) != '0) begin
      pick_victim = first_way(allowed & ~valid);
    end else if (allowed[lru]) begin
      pick_victim = lru;
    end else begin
      pick_victim = first_way(allowed);
    end
  endfunction

  function automatic logic is_host_op(input pipe_op_e op);
    is_host_op = (op == OP_READ) || (op == OP_WRITE) || (op == OP_PREAD) || (op == OP_PWRITE);
  endfunction

  // A new lookup needs a victim way, counting the one the compare stage may take
  function automatic logic victim_room(input logic [DESC_WAYS-1:0] allowed,
                                       input logic                 same_set);
    logic [DC_WAY_W:0] count;
    count = '0;
    for (int w = 0; w < DESC_WAYS; w++) begin
      count = count + (DC_WAY_W + 1)'(allowed[w]);
    end
    victim_room = same_set ? (count >= (DC_WAY_W + 1)'(2)) : (count != '0);
  endfunction

endpackage
