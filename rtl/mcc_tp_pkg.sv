// ============================================================================
// mcc_tp_pkg.sv : tracker pool types, granule mask and priority encoder
// ============================================================================

package mcc_tp_pkg;

  import mcc_pkg::*;

  typedef enum logic [3:0] {
    PH_FREE     = 4'd0,
    PH_COMPRESS = 4'd1,   // line in the compressor
    PH_QUEUE    = 4'd2,   // waiting for the line check or the pipeline
    PH_PIPE     = 4'd3,   // in the descriptor pipeline
    PH_READ     = 4'd4,   // line read holds or waits for its burst
    PH_ZERO     = 4'd5,   // line returned without a DRAM access
    PH_SEND     = 4'd6,   // read data with the host port
    PH_MERGE    = 4'd7,   // old line captured, merge not yet taken
    PH_MERGING  = 4'd8,   // merge in the burst writer
    PH_GROUP    = 4'd9,   // member of a write group
    PH_PARK     = 4'd10,  // growing write waiting for a chunk
    PH_DONE     = 4'd11,  // write done, completion not yet sent
    PH_HOLD     = 4'd12,  // write waiting for its burst release or a read of its line
    PH_TAKE     = 4'd13   // read line taken from a parked write
  } slot_phase_e;

  // Live and poisoned granules of a result, one cycle after the result
  typedef struct packed {
    logic [GRANULES-1:0] live;
    logic [GRANULES-1:0] poison;
  } bc_mask_t;

  // Sealed group body, kept by the burst check under the leader's slot
  typedef struct packed {
    logic [3:0]                                      count;
    logic [GROUP_MAX-1:0][$bits(group_member_t)-1:0] member;
    logic [GRANULES-1:0]                             live;
    logic [GRANULES-1:0]                             poison;
    logic                                            need_read;
  } grp_body_t;

  // Granules of a line from its first granule and size
  function automatic logic [GRANULES-1:0] slot_gran_mask(input logic [2:0] gran,
                                                         input logic [GRAN_W-1:0] size);
    logic [2*GRANULES-1:0] wide;
    wide           = ((2 * GRANULES)'(1) << size) - 1'b1;
    wide           = wide << gran;
    slot_gran_mask = wide[GRANULES-1:0];
  endfunction

  // Lowest set bit of a vector, as a balanced tree of two-way selects
  localparam int FIRST_W = 256;
  localparam int FIRST_IDX = $clog2(FIRST_W);

  function automatic logic [FIRST_IDX:0] first_one(input logic [FIRST_W-1:0] vec);
    logic [FIRST_W-1:0]                any;
    logic [FIRST_W-1:0][FIRST_IDX-1:0] idx;
    for (int n = 0; n < FIRST_W; n++) begin
      any[n] = vec[n];
      idx[n] = FIRST_IDX'(n);
    end
    for (int l = 1; l <= FIRST_IDX; l++) begin
      for (int n = 0; n < (FIRST_W >> l); n++) begin
        idx[n] = any[2*n] ? idx[2*n] : idx[2*n+1];
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    first_one = {any[0], idx[0]};
  endfunction

endpackage
