// ============================================================================
// mcc_ma_age.sv : wait order of the arbiter's candidates
// ============================================================================

module mcc_ma_age
  import mcc_pkg::*;
#(
  parameter  int REQUESTERS = 5,
  parameter  int HOLD       = 4,
  localparam int CANDIDATES = REQUESTERS + HOLD
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic [AGE_W-1:0]                     i_now,

  // Requester ports and heads, and the age stamps of the offered requests
  input  logic [REQUESTERS-1:0]                i_req_valid,
  input  logic [REQUESTERS-1:0]                i_req_ready,
  input  logic [REQUESTERS-1:0]                i_entry_valid,
  input  logic [REQUESTERS-1:0]                i_head_take,
  input  logic [REQUESTERS-1:0][AGE_W-1:0]     i_stamp,

  // Rows held aside
  input  logic [HOLD-1:0]                      i_hold_valid,
  input  logic [HOLD-1:0]                      i_hold_grant,
  input  logic [REQUESTERS-1:0]                i_park,
  input  logic [HOLD-1:0]                      i_park_slot,

  // Background work that a demand slot waits on, at that slot's age
  input  logic                                 i_promote_recomp,
  input  logic [AGE_W-1:0]                     i_promote_recomp_age,
  input  logic                                 i_promote_scrub,
  input  logic [AGE_W-1:0]                     i_promote_scrub_age,
  output logic                                 o_promote_recomp,
  output logic                                 o_promote_scrub,

  // Candidates, and those that take a promoted age
  input  logic [CANDIDATES-1:0]                i_cand_valid,
  input  logic [CANDIDATES-1:0]                i_cand_promote_recomp,
  input  logic [CANDIDATES-1:0]                i_cand_promote_scrub,

  output logic [CANDIDATES-1:0][AGE_W-1:0]     o_wait,
  output logic [CANDIDATES-1:0][CANDIDATES-1:0] o_older
);

  // Sources of a wait: requester heads, rows held aside, then the two
  // promoted ages
  localparam int SRC_RECOMP = CANDIDATES;
  localparam int SRC_SCRUB  = CANDIDATES + 1;
  localparam int SOURCES    = CANDIDATES + 2;
  localparam int PAIRS      = SOURCES * (SOURCES - 1) / 2;

  localparam logic [AGE_W-1:0] WAIT_MAX = '1;
  localparam logic [AGE_W-1:0] WAIT_TOP = WAIT_MAX - 1'b1;

  function automatic int pair_of(input int x, input int y);
    return x * SOURCES - x * (x + 1) / 2 + (y - x - 1);
  endfunction

  // Waits in stamp form. A wait w below 2**AGE_W is the stamp now - w with a
  // flag that says the stamp lies ahead of now, so a wait compare becomes a
  // compare of two stamps: the flagged one has waited longer, and two of the
  // same flag go by the stamp. A request's own stamp thus meets the other
  // waits through one compare, with no subtract in front of it.
  function automatic logic stamp_ge(input logic [AGE_W-1:0] stamp_x, input logic ahead_x,
                                    input logic [AGE_W-1:0] stamp_y, input logic ahead_y);
    return (ahead_x == ahead_y) ? (stamp_x <= stamp_y) : ahead_x;
  endfunction

  function automatic logic stamp_gt(input logic [AGE_W-1:0] stamp_x, input logic ahead_x,
                                    input logic [AGE_W-1:0] stamp_y, input logic ahead_y);
    return (ahead_x == ahead_y) ? (stamp_x < stamp_y) : ahead_x;
  endfunction

  // ==========================================================================
  // Cycle count
  // ==========================================================================

  // A copy of the free-running cycle count, formed a cycle ahead, keeps the
  // count's input delay off the stamp compares of the requester heads
  logic [AGE_W-1:0] now_r;
  logic [AGE_W-1:0] now_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r      <= '0;
      now_next_r <= AGE_W'(1);
    end else begin
      now_r      <= i_now + 1'b1;
      now_next_r <= i_now + AGE_W'(2);
    end
  end

  // ==========================================================================
  // Waits
  // ==========================================================================

  // Every wait counts one a cycle while its request stays at the port, and
  // stops at WAIT_MAX, where the request is saturated. Requests that stay
  // thus age in step, and the order of two saturated ones is the order that
  // they had in the cycle before the later one saturated.
  logic [REQUESTERS-1:0][AGE_W-1:0] ent_wait_r;
  logic [REQUESTERS-1:0]            ent_sat_r;
  logic [HOLD-1:0][AGE_W-1:0]       hold_wait_r;
  logic [HOLD-1:0]                  hold_sat_r;
  logic                             pr_r;
  logic [AGE_W-1:0]                 pr_age_r;
  logic [AGE_W-1:0]                 pr_wait_r;
  logic                             pr_sat_r;
  logic                             ps_r;
  logic [AGE_W-1:0]                 ps_age_r;
  logic [AGE_W-1:0]                 ps_wait_r;
  logic                             ps_sat_r;

  logic [REQUESTERS-1:0]            offer_r;
  logic [REQUESTERS-1:0][AGE_W-1:0] offer_wait_r;

  logic [SOURCES-1:0][AGE_W-1:0]    src_wait;
  logic [SOURCES-1:0]               src_sat;
  logic [SOURCES-1:0]               src_fresh;
  logic [SOURCES-1:0][AGE_W-1:0]    src_counted;
  logic [REQUESTERS-1:0][AGE_W-1:0] stamp_wait;

  // A request offered while its entry is full waits at the requester's
  // port, unchanged, and is counted from its stamp there. A request new at
  // a head never counts as saturated, so it ranks behind every request that
  // has waited at the port. A fresh source is a request new at a head and
  // not offered before; its wait is the one taken from its stamp, and every
  // other wait is counted in a register.
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      stamp_wait[r]  = now_r - i_stamp[r];
      src_fresh[r]   = !i_entry_valid[r] && !offer_r[r];
      src_counted[r] = i_entry_valid[r] ? ent_wait_r[r] : offer_wait_r[r];
      src_wait[r]    = src_fresh[r] ? stamp_wait[r] : src_counted[r];
      src_sat[r]     = i_entry_valid[r] && ent_sat_r[r];
    end
    for (int h = 0; h < HOLD; h++) begin
      src_fresh[REQUESTERS+h]   = 1'b0;
      src_counted[REQUESTERS+h] = hold_wait_r[h];
      src_sat[REQUESTERS+h]     = hold_sat_r[h];
    end
    src_fresh[SRC_RECOMP]   = 1'b0;
    src_counted[SRC_RECOMP] = pr_wait_r;
    src_sat[SRC_RECOMP]     = pr_sat_r;
    src_fresh[SRC_SCRUB]    = 1'b0;
    src_counted[SRC_SCRUB]  = ps_wait_r;
    src_sat[SRC_SCRUB]      = ps_sat_r;
    for (int x = REQUESTERS; x < SOURCES; x++) begin
      src_wait[x] = src_counted[x];
    end
  end

  // Stamp form of every wait: a fresh source's own stamp, and a counted
  // wait's stamp formed from registers
  logic [REQUESTERS-1:0]         stamp_ahead;
  logic [SOURCES-1:0][AGE_W-1:0] src_stamp;
  logic [SOURCES-1:0]            src_ahead_now;

  always_comb begin
    for (int x = 0; x < SOURCES; x++) begin
      if (x < REQUESTERS && src_fresh[x]) begin
        src_stamp[x]     = i_stamp[x];
        src_ahead_now[x] = stamp_ahead[x];
      end else begin
        src_stamp[x]     = now_r - src_counted[x];
        src_ahead_now[x] = (src_counted[x] > now_r);
      end
    end
  end

  // A stamp is counted from when it is taken, and saturates only by
  // counting, so that the pair order of the cycle before is known. The next
  // wait of a fresh source is formed from its stamp and a count a cycle
  // ahead, its limits by stamp compares, so no subtract lies in front of a
  // compare.
  localparam logic [AGE_W-1:0] LOAD_TOP = WAIT_TOP - 1'b1;

  logic [REQUESTERS-1:0][AGE_W-1:0] stamp_next;
  logic [REQUESTERS-1:0]            stamp_load_top;
  logic [REQUESTERS-1:0]            stamp_park_top;
  logic [REQUESTERS-1:0][AGE_W-1:0] load_next;
  logic [REQUESTERS-1:0][AGE_W-1:0] park_next;
  logic [REQUESTERS-1:0]            park_next_sat;

  always_comb begin
    logic [AGE_W-1:0] load_top_stamp;
    logic [AGE_W-1:0] park_top_stamp;
    load_top_stamp = now_r - LOAD_TOP;
    park_top_stamp = now_r - WAIT_TOP;
    for (int r = 0; r < REQUESTERS; r++) begin
      stamp_ahead[r]    = (i_stamp[r] > now_r);
      stamp_next[r]     = now_next_r - i_stamp[r];
      stamp_load_top[r] = stamp_ge(i_stamp[r], stamp_ahead[r], load_top_stamp, LOAD_TOP > now_r);
      stamp_park_top[r] = stamp_ge(i_stamp[r], stamp_ahead[r], park_top_stamp, WAIT_TOP > now_r);
      // wait at the port, whatever the entry holds
      if (offer_r[r]) begin
        load_next[r] = (offer_wait_r[r] >= LOAD_TOP) ? WAIT_TOP : offer_wait_r[r] + 1'b1;
      end else begin
        load_next[r] = stamp_load_top[r] ? WAIT_TOP : stamp_next[r];
      end
      // wait of the head
      if (src_fresh[r]) begin
        park_next[r]     = stamp_park_top[r] ? WAIT_MAX : stamp_next[r];
        park_next_sat[r] = stamp_park_top[r];
      end else begin
        park_next[r]     = (src_counted[r] >= WAIT_TOP) ? WAIT_MAX : src_counted[r] + 1'b1;
        park_next_sat[r] = src_sat[r] || (src_counted[r] >= WAIT_TOP);
      end
    end
  end

  // A park moves a head's request, its wait and its order into a free row
  // slot
  logic [HOLD-1:0][AGE_W-1:0] park_wait;
  logic [HOLD-1:0]            park_sat;

  always_comb begin
    park_wait = '0;
    park_sat  = '0;
    for (int h = 0; h < HOLD; h++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        park_wait[h] |= (i_park[r] && i_park_slot[h]) ? park_next[r] : '0;
        park_sat[h]  |= i_park[r] && i_park_slot[h] && park_next_sat[r];
      end
    end
  end

  logic [HOLD-1:0] park_in;

  assign park_in = (i_park != '0) ? i_park_slot : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_sat_r  <= '0;
      hold_sat_r <= '0;
    end else begin
      for (int r = 0; r < REQUESTERS; r++) begin
        ent_sat_r[r] <= i_entry_valid[r] && (ent_sat_r[r] || ent_wait_r[r] == WAIT_TOP);
      end
      for (int h = 0; h < HOLD; h++) begin
        hold_sat_r[h] <= park_in[h] ? park_sat[h]
                       :              (hold_sat_r[h] || hold_wait_r[h] == WAIT_TOP);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_r      <= '0;
      offer_wait_r <= '0;
    end else begin
      offer_r <= i_req_valid & ~i_req_ready;
      for (int r = 0; r < REQUESTERS; r++) begin
        offer_wait_r[r] <= load_next[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_wait_r  <= '0;
      hold_wait_r <= '0;
    end else begin
      for (int r = 0; r < REQUESTERS; r++) begin
        if (!i_entry_valid[r]) begin
          ent_wait_r[r] <= load_next[r];
        end else if (!ent_sat_r[r]) begin
          ent_wait_r[r] <= ent_wait_r[r] + 1'b1;
        end
      end
      for (int h = 0; h < HOLD; h++) begin
        if (park_in[h]) begin
          hold_wait_r[h] <= park_wait[h];
        end else if (!hold_sat_r[h]) begin
          hold_wait_r[h] <= hold_wait_r[h] + 1'b1;
        end
      end
    end
  end

  // A promoted age is counted from its stamp when it starts or changes,
  // then in step with the rest
  function automatic logic [AGE_W-1:0] promote_load(input logic [AGE_W-1:0] wait_now);
    return (wait_now >= LOAD_TOP) ? WAIT_TOP : wait_now + 1'b1;
  endfunction

  logic pr_keep;
  logic ps_keep;

  assign pr_keep = i_promote_recomp && pr_r && (i_promote_recomp_age == pr_age_r);
  assign ps_keep = i_promote_scrub && ps_r && (i_promote_scrub_age == ps_age_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pr_r     <= 1'b0;
      ps_r     <= 1'b0;
      pr_sat_r <= 1'b0;
      ps_sat_r <= 1'b0;
    end else begin
      pr_r     <= i_promote_recomp;
      ps_r     <= i_promote_scrub;
      pr_sat_r <= pr_keep && (pr_sat_r || pr_wait_r == WAIT_TOP);
      ps_sat_r <= ps_keep && (ps_sat_r || ps_wait_r == WAIT_TOP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pr_age_r  <= '0;
      ps_age_r  <= '0;
      pr_wait_r <= '0;
      ps_wait_r <= '0;
    end else begin
      pr_age_r <= i_promote_recomp_age;
      ps_age_r <= i_promote_scrub_age;
      if (!pr_keep) begin
        pr_wait_r <= promote_load(i_now - i_promote_recomp_age);
      end else if (!pr_sat_r) begin
        pr_wait_r <= pr_wait_r + 1'b1;
      end
      if (!ps_keep) begin
        ps_wait_r <= promote_load(i_now - i_promote_scrub_age);
      end else if (!ps_sat_r) begin
        ps_wait_r <= ps_wait_r + 1'b1;
      end
    end
  end

  assign o_promote_recomp = pr_r;
  assign o_promote_scrub  = ps_r;

  // ==========================================================================
  // Order of the sources
  // ==========================================================================

  // Pair compares of the sources' waits: src_ge[x][y] says that x has
  // waited at least as long as y, src_gt[x][y] longer. They are formed
  // ahead of any promotion, which selects among their one-bit results and
  // never among the waits.
  logic [SOURCES-1:0][SOURCES-1:0]  src_ge;
  logic [SOURCES-1:0][SOURCES-1:0]  src_gt;

  // A pair with a fresh source compares stamps, any other pair its counted
  // waits
  always_comb begin
    for (int x = 0; x < SOURCES; x++) begin
      src_ge[x][x] = 1'b1;
      src_gt[x][x] = 1'b0;
      for (int y = x + 1; y < SOURCES; y++) begin
        if (src_fresh[x] || src_fresh[y]) begin
          src_ge[x][y] = stamp_ge(src_stamp[x], src_ahead_now[x], src_stamp[y], src_ahead_now[y]);
          src_gt[x][y] = stamp_gt(src_stamp[x], src_ahead_now[x], src_stamp[y], src_ahead_now[y]);
        end else begin
          src_ge[x][y] = (src_counted[x] >= src_counted[y]);
          src_gt[x][y] = (src_counted[x] > src_counted[y]);
        end
        src_ge[y][x] = !src_gt[x][y];
        src_gt[y][x] = !src_ge[x][y];
      end
    end
  end

  // ahead_r holds, for each pair x < y, whether x ranked ahead of y in the
  // cycle before. Two saturated sources keep that order, a saturated source
  // goes ahead of one that is not, and any other pair is ordered by the
  // longer wait, equal waits by the lower source.
  logic [PAIRS-1:0]                 ahead_r;
  logic [SOURCES-1:0][SOURCES-1:0]  src_ahead;

  always_comb begin
    for (int x = 0; x < SOURCES; x++) begin
      for (int y = 0; y < SOURCES; y++) begin
        if (x == y) begin
          src_ahead[x][y] = 1'b0;
        end else if (src_sat[x] != src_sat[y]) begin
          src_ahead[x][y] = src_sat[x];
        end else if (src_sat[x]) begin
          src_ahead[x][y] = (x < y) ? ahead_r[pair_of(x, y)] : !ahead_r[pair_of(y, x)];
        end else if (x < y) begin
          src_ahead[x][y] = src_ge[x][y];
        end else begin
          src_ahead[x][y] = src_gt[x][y];
        end
      end
    end
  end

  // Each pair takes the order of the requests that it holds in the next
  // cycle, so a parked request keeps its place. At most one head parks in
  // a cycle.
  logic [PAIRS-1:0] ahead_nxt;

  // The moved pairs are selected in parallel from the one-hot park, so the
  // park's late select passes one level of logic
  always_comb begin
    logic moved;
    for (int x = 0; x < SOURCES; x++) begin
      for (int y = x + 1; y < SOURCES; y++) begin
        ahead_nxt[pair_of(x, y)] = src_ahead[x][y];
      end
    end
    for (int h = 0; h < HOLD; h++) begin
      for (int y = 0; y < SOURCES; y++) begin
        if (y < REQUESTERS + h) begin
          moved = 1'b0;
          for (int r = 0; r < REQUESTERS; r++) begin
            if (r != y) begin
              moved |= i_park[r] && src_ahead[y][r];
            end
          end
          if (park_in[h] && !(y < REQUESTERS && i_park[y])) begin
            ahead_nxt[pair_of(y, REQUESTERS + h)] = moved;
          end
        end else if (y > REQUESTERS + h) begin
          moved = 1'b0;
          for (int r = 0; r < REQUESTERS; r++) begin
            moved |= i_park[r] && src_ahead[r][y];
          end
          if (park_in[h]) begin
            ahead_nxt[pair_of(REQUESTERS + h, y)] = moved;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= ahead_nxt;
    end
  end

  // ==========================================================================
  // Order of the candidates
  // ==========================================================================

  // A promoted candidate ranks by its promoted age. A saturated candidate
  // ranks ahead of every other one, and two saturated ones of different
  // sources by the registered pair order alone, which keeps the wait compare
  // off that choice. Two candidates of one source, or of equal waits, go by
  // the lower index. The promotion and the candidate's kind select one-bit
  // pair results, so neither lies in front of a wait compare.
  logic [SOURCES-1:0][SOURCES-1:0]       src_kept;
  logic [CANDIDATES-1:0]                 cand_sat;
  logic [CANDIDATES-1:0][SOURCES-1:0]    cand_kept_row;
  logic [CANDIDATES-1:0][SOURCES-1:0]    cand_ge_row;
  logic [CANDIDATES-1:0][SOURCES-1:0]    cand_gt_row;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] cand_kept;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] cand_ge;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] cand_gt;

  always_comb begin
    logic same;
    for (int x = 0; x < SOURCES; x++) begin
      for (int y = 0; y < SOURCES; y++) begin
        if (x == y) begin
          src_kept[x][y] = 1'b0;
        end else if (x < y) begin
          src_kept[x][y] = ahead_r[pair_of(x, y)];
        end else begin
          src_kept[x][y] = !ahead_r[pair_of(y, x)];
        end
      end
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (i_cand_promote_recomp[c]) begin
        cand_sat[c]      = src_sat[SRC_RECOMP];
        o_wait[c]        = src_wait[SRC_RECOMP];
        cand_kept_row[c] = src_kept[SRC_RECOMP];
        cand_ge_row[c]   = src_ge[SRC_RECOMP];
        cand_gt_row[c]   = src_gt[SRC_RECOMP];
      end else if (i_cand_promote_scrub[c]) begin
        cand_sat[c]      = src_sat[SRC_SCRUB];
        o_wait[c]        = src_wait[SRC_SCRUB];
        cand_kept_row[c] = src_kept[SRC_SCRUB];
        cand_ge_row[c]   = src_ge[SRC_SCRUB];
        cand_gt_row[c]   = src_gt[SRC_SCRUB];
      end else begin
        cand_sat[c]      = src_sat[c];
        o_wait[c]        = src_wait[c];
        cand_kept_row[c] = src_kept[c];
        cand_ge_row[c]   = src_ge[c];
        cand_gt_row[c]   = src_gt[c];
      end
    end
    for (int a = 0; a < CANDIDATES; a++) begin
      for (int b = 0; b < CANDIDATES; b++) begin
        if (i_cand_promote_recomp[b]) begin
          cand_kept[a][b] = cand_kept_row[a][SRC_RECOMP];
          cand_ge[a][b]   = cand_ge_row[a][SRC_RECOMP];
          cand_gt[a][b]   = cand_gt_row[a][SRC_RECOMP];
        end else if (i_cand_promote_scrub[b]) begin
          cand_kept[a][b] = cand_kept_row[a][SRC_SCRUB];
          cand_ge[a][b]   = cand_ge_row[a][SRC_SCRUB];
          cand_gt[a][b]   = cand_gt_row[a][SRC_SCRUB];
        end else begin
          cand_kept[a][b] = cand_kept_row[a][b];
          cand_ge[a][b]   = cand_ge_row[a][b];
          cand_gt[a][b]   = cand_gt_row[a][b];
        end
      end
    end
    // Candidates of one source have equal waits, and a source's own pair
    // results say so (at least as long, not longer)
    for (int a = 0; a < CANDIDATES; a++) begin
      for (int b = 0; b < CANDIDATES; b++) begin
        same = (i_cand_promote_recomp[a] && i_cand_promote_recomp[b])
            || (i_cand_promote_scrub[a] && i_cand_promote_scrub[b]);
        if (a == b) begin
          o_older[a][b] = 1'b0;
        end else if (cand_sat[a] != cand_sat[b]) begin
          o_older[a][b] = cand_sat[a];
        end else if (cand_sat[a] && !same) begin
          o_older[a][b] = cand_kept[a][b];
        end else if (a < b) begin
          o_older[a][b] = cand_ge[a][b];
        end else begin
          o_older[a][b] = cand_gt[a][b];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Sources that keep their request into the next cycle, counting in step
  logic [SOURCES-1:0] src_stay;

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      src_stay[r] = i_entry_valid[r] && !i_head_take[r];
    end
    for (int h = 0; h < HOLD; h++) begin
      src_stay[REQUESTERS+h] = i_hold_valid[h] && !i_hold_grant[h];
    end
    src_stay[SRC_RECOMP] = pr_keep;
    src_stay[SRC_SCRUB]  = ps_keep;
  end

  // The cycle count steps by one from zero after reset, so the copies hold it
  a_now_copy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    now_r == i_now && now_next_r == i_now + 1'b1);

  a_one_park : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(i_park) && (i_park == '0 || $onehot(i_park_slot)));

  // Saturated waits read as WAIT_MAX, counted ones stay below it until then
  for (genvar x = 0; x < SOURCES; x++) begin : g_src_checks
    a_sat_max : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      src_sat[x] |-> src_wait[x] == WAIT_MAX);

    if (x >= REQUESTERS) begin : g_counted
      a_unsat_below : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (src_stay[x] && !src_sat[x]) |-> src_wait[x] != WAIT_MAX);
    end

    // The order never inverts: two requests that stay at the port keep
    // their order, however long they wait
    for (genvar y = 0; y < SOURCES; y++) begin : g_pair
      if (x != y) begin : g_distinct
        a_order_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (src_stay[x] && src_stay[y] && src_ahead[x][y]) |=> src_ahead[x][y]);
      end
    end
  end

  // The selected pair results are the compares of the candidates' waits
  for (genvar a = 0; a < CANDIDATES; a++) begin : g_cmp_checks
    for (genvar b = 0; b < CANDIDATES; b++) begin : g_pair
      a_pair_compare : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_cand_valid[a] && i_cand_valid[b])
        |-> cand_ge[a][b] == (o_wait[a] >= o_wait[b]) && cand_gt[a][b] == (o_wait[a] > o_wait[b]));
    end
  end

  // The order of valid candidates is total: exactly one of a pair ranks
  // ahead
  for (genvar a = 0; a < CANDIDATES; a++) begin : g_cand_checks
    for (genvar b = a + 1; b < CANDIDATES; b++) begin : g_pair
      a_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_cand_valid[a] && i_cand_valid[b]) |-> o_older[a][b] != o_older[b][a]);
    end
  end
`endif

endmodule
