// ============================================================================
// mcc_sm_pkg.sv : space manager types for growing lines
// ============================================================================

package mcc_sm_pkg;

  import mcc_pkg::*;

  // Lines with a growing write parked on them, which the repack places last
  typedef struct packed {
    logic [LINES_PER_SEG-1:0]             mask;
    logic [LINES_PER_SEG-1:0][GRAN_W-1:0] size;   // new sizes in granules
    logic [LINE_IDX_W-1:0]                first;  // line of the first candidate
  } grow_set_t;

  function automatic grow_set_t grow_set_of(input grow_t grow);
    grow_set_of = '0;
    if (grow.valid) begin
      grow_set_of.mask[grow.line] = 1'b1;
      grow_set_of.size[grow.line] = grow.size;
      grow_set_of.first           = grow.line;
    end
  endfunction

  // A later write of a line brings its later size
  function automatic grow_set_t grow_set_merge(input grow_set_t held, input grow_set_t more);
    grow_set_merge      = held;
    grow_set_merge.mask = held.mask | more.mask;
    for (int l = 0; l < LINES_PER_SEG; l++) begin
      if (more.mask[l]) begin
        grow_set_merge.size[l] = more.size[l];
      end
    end
    if (held.mask == '0) begin
      grow_set_merge.first = more.first;
    end
  endfunction

endpackage
