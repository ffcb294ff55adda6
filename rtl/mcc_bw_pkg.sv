// ============================================================================
// mcc_bw_pkg.sv : burst writer group state records
// ============================================================================

package mcc_bw_pkg;
  import mcc_pkg::*;

  // Members after the leader, whose slot is the group's index
  localparam int FOLLOWERS = GROUP_MAX - 1;

  // Bits of one granule
  localparam int GRAN_BITS = 64;

  // Read of a read-modify-write
  typedef struct packed {
    logic [BURST_ADDR_W-1:0] burst;
    logic [AGE_W-1:0]        age;
    logic [GRANULES-1:0]     ignore;      // granules outside the device check
  } bw_rd_t;

  // Write build
  typedef struct packed {
    logic [BURST_ADDR_W-1:0]                         burst;
    logic [AGE_W-1:0]                                age;
    logic [GRANULES-1:0]                             keep;      // granules written with data
    logic [GRANULES-1:0]                             nbr;       // kept granules from the read
    logic [GRANULES-1:0]                             poison;    // granules of poisoned lines
    logic [3:0]                                      count;
    logic                                            need_read;
    logic [GROUP_MAX-1:0][$bits(group_member_t)-1:0] member;
  } bw_bld_t;

  // Poison mark of the read's live neighbours
  typedef struct packed {
    logic [SEG_W-1:0]        seg;
    logic [SBURST_W-1:0]     sburst;
    logic [BURST_ADDR_W-1:0] burst;
  } bw_mark_t;

  // Completions after the B
  typedef struct packed {
    logic [3:0]                          count;
    logic [FOLLOWERS-1:0][SLOT_W-1:0]    slot;   // members 1 and up
  } bw_done_t;

  // Granules first to first + size - 1
  function automatic logic [GRANULES-1:0] gran_range(input logic [2:0] first,
                                                     input logic [GRAN_W-1:0] size);
    for (int g = 0; g < GRANULES; g++) begin
      gran_range[g] = (GRAN_W'(g) >= GRAN_W'(first)) && (GRAN_W'(g) < GRAN_W'(first) + size);
    end
  endfunction

endpackage
