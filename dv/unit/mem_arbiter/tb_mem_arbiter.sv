// ============================================================================
// tb_mem_arbiter.sv : downstream arbiter unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_mem_arbiter;
  import mcc_pkg::*;

  localparam int REQ       = 5;
  localparam int BG_REQ    = 4;
  localparam int POOL      = 600;
  localparam int HOT       = 48;
  localparam int MAX_CYCLE = 400000;
  localparam int FAIL_ROUNDS = 6;

  // ==========================================================================
  // Clock, reset, configuration
  // ==========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cfg_t        cfg;
  logic [15:0] rh_threshold;
  logic [7:0]  rh_trc;
  logic [15:0] corr_limit;

  always_comb begin
    cfg                   = '0;
    cfg.rh_threshold      = rh_threshold;
    cfg.rh_clear_interval = 32'hFFFF_FFFF;
    cfg.trc               = rh_trc;
    cfg.corr_limit        = corr_limit;
  end

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic [REQ-1:0]                 req_valid;
  logic [REQ-1:0]                 req_ready;
  ds_req_t [REQ-1:0]              req;
  ds_mask_t [REQ-1:0]             req_mask;
  logic [REQ-1:0][DS_DATA_W-1:0]  req_wdata;

  // The masks go on a port of their own, with the request. Continuous
  // assignments keep the random streams of the processes as they were.
  for (genvar r = 0; r < REQ; r++) begin : g_req_mask
    assign req_mask[r] = mask_of(req[r]);
  end
  logic                           rsp_valid;
  ds_rsp_t                        rsp;
  logic [DS_DATA_W-1:0]           rsp_data;

  logic                           awvalid;
  logic                           awready;
  logic [DS_ID_W-1:0]             awid;
  logic [DRAM_ADDR_W-1:0]         awaddr;
  logic [7:0]                     awlen;
  logic [2:0]                     awsize;
  logic [1:0]                     awburst;
  logic                           wvalid;
  logic                           wready;
  logic [DS_DATA_W-1:0]           wdata;
  logic [DS_DATA_W/8-1:0]         wstrb;
  logic [DS_USER_W-1:0]           wuser;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  logic [DS_ID_W-1:0]             bid;
  logic [1:0]                     bresp;
  logic                           arvalid;
  logic                           arready;
  logic [DS_ID_W-1:0]             arid;
  logic [DRAM_ADDR_W-1:0]         araddr;
  logic [7:0]                     arlen;
  logic [2:0]                     arsize;
  logic [1:0]                     arburst;
  logic                           rvalid;
  logic                           rready;
  logic [DS_ID_W-1:0]             rid;
  logic [DS_DATA_W-1:0]           rdata;
  logic [DS_USER_W-1:0]           ruser;
  logic [1:0]                     rresp;

  logic                           nrr_valid;
  logic                           nrr_ready;
  logic                           nrr_subch;
  logic                           nrr_rank;
  logic [MAP_BANK_W-1:0]          nrr_bank;
  logic [MAP_ROW_W-1:0]           nrr_row;
  logic [ALL_DEVICES-1:0][15:0]   dev_count;
  logic [ALL_DEVICES-1:0]         failed;
  logic                           ev_dev_failed;
  logic                           ev_corrected;
  logic                           ev_uncorr;
  logic                           err_valid;
  err_rec_t                       err_rec;
  logic                           fail_valid;
  err_rec_t                       fail_rec;
  logic                           stat_bg_slot;
  logic                           stat_rh_request;
  logic [AGE_W-1:0]               now;

  logic             promote_recomp;
  logic [AGE_W-1:0] promote_recomp_age;
  logic             promote_scrub;
  logic [AGE_W-1:0] promote_scrub_age;

  // The arbiter's requester heads: its entry while that holds a request it
  // took and did not grant, else the port. The order checks look at the
  // heads, and a head leaves when granted or moved aside.
  logic [REQ-1:0]    head_valid;
  logic [REQ-1:0]    head_take;
  ds_req_t [REQ-1:0] head_req;

  assign head_valid = dut.head_valid;
  assign head_take  = dut.head_take;
  assign head_req   = dut.head_req;

  mcc_mem_arbiter #(
    .ROWHAMMER_EN (1'b1),
    .REQUESTERS   (REQ)
  ) dut (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_now             (now),
    .i_cfg             (cfg),
    .i_req_valid       (req_valid),
    .o_req_ready       (req_ready),
    .i_req             (req),
    .i_req_mask        (req_mask),
    .i_req_wdata       (req_wdata),
    .i_promote_recomp     (promote_recomp),
    .i_promote_recomp_age (promote_recomp_age),
    .i_promote_scrub      (promote_scrub),
    .i_promote_scrub_age  (promote_scrub_age),
    .i_rsp_hold           (1'b0),
    .o_rsp_valid       (rsp_valid),
    .o_rsp             (rsp),
    .o_rsp_data        (rsp_data),
    .o_awvalid         (awvalid),
    .i_awready         (awready),
    .o_awid            (awid),
    .o_awaddr          (awaddr),
    .o_awlen           (awlen),
    .o_awsize          (awsize),
    .o_awburst         (awburst),
    .o_wvalid          (wvalid),
    .i_wready          (wready),
    .o_wdata           (wdata),
    .o_wstrb           (wstrb),
    .o_wuser           (wuser),
    .o_wlast           (wlast),
    .i_bvalid          (bvalid),
    .o_bready          (bready),
    .i_bid             (bid),
    .i_bresp           (bresp),
    .o_arvalid         (arvalid),
    .i_arready         (arready),
    .o_arid            (arid),
    .o_araddr          (araddr),
    .o_arlen           (arlen),
    .o_arsize          (arsize),
    .o_arburst         (arburst),
    .i_rvalid          (rvalid),
    .o_rready          (rready),
    .i_rid             (rid),
    .i_rdata           (rdata),
    .i_ruser           (ruser),
    .i_rresp           (rresp),
    .i_rlast           (1'b1),
    .o_nrr_valid       (nrr_valid),
    .i_nrr_ready       (nrr_ready),
    .o_nrr_subch       (nrr_subch),
    .o_nrr_rank        (nrr_rank),
    .o_nrr_bank        (nrr_bank),
    .o_nrr_row         (nrr_row),
    .o_dev_count       (dev_count),
    .o_failed          (failed),
    .o_ev_dev_failed   (ev_dev_failed),
    .o_ev_corrected    (ev_corrected),
    .o_ev_uncorr       (ev_uncorr),
    .o_err_valid       (err_valid),
    .o_err_rec         (err_rec),
    .o_fail_valid      (fail_valid),
    .o_fail_rec        (fail_rec),
    .o_stat_bg_slot    (stat_bg_slot),
    .o_stat_rh_request (stat_rh_request)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  int errors;

  task automatic fail(input string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endtask

  typedef enum int {
    FAULT_NONE,
    FAULT_DEVICE,
    FAULT_TWO_DEVICES,
    FAULT_BUS
  } fault_e;

  // One request as the test made it
  typedef struct {
    ds_req_t                req;
    logic [DS_DATA_W-1:0]   wdata;
    logic [DS_DATA_W-1:0]   expect_data;
    int                     issued_cycle;
    fault_e                 fault;
    int                     fault_device;
  } item_t;

  item_t                  queue_q[REQ][$];
  item_t                  outstanding[int];      // by tag
  int                     burst_owner[longint];  // burst -> tag
  logic [DS_DATA_W-1:0]   memory[longint];
  logic [DS_USER_W-1:0]   memory_user[longint];
  logic [BURST_ADDR_W-1:0] burst_pool[POOL];
  logic [BURST_ADDR_W-1:0] hot_pool[HOT];
  bit                     use_hot;
  int                     nrr_percent;
  int                     row_count[longint];
  int                     refreshes;
  int                     row_peak;
  int                     two_taken;
  int                     resets;
  int                     tag_next[REQ];
  logic [AGE_W-1:0]       now_r;
  int                     r_key_presented;
  int                     b_key_presented;
  bit                     down_done[int];        // by tag: its R or B taken

  // Phase knobs
  int   arrive_percent;
  bit   down_busy;
  int   fault_percent;
  bit   check_order;
  bit   recomp_mix;
  bit   promote_mix;
  bit   promote_fixed;    // promotion inputs set by a directed check
  bit   pf_mix;
  bit   stream_mode;
  bit   fixed_device;
  int   lat_min;
  int   lat_max;
  bit   mask_mix;         // reads carry random ignore and hole masks
  int   hold_left;        // next AR and AW handshakes whose R or B is withheld
  int   held_count;

  // Counters
  int   issued;
  int   completed;
  int   bg_grants_model;
  int   bg_slot_pulses;
  int   id_seen[int];
  int   id_reused;
  int   corrected_seen;
  int   masked_seen;      // device faults decoded under ignore or hole masks
  int   uncorr_seen;
  int   bus_seen;
  int   recomp_demand;
  int   pf_first;
  int   stream_lines;
  int   stream_fills;
  int   stream_scrubs;
  int   stream_grants;
  int   pf_backlog;
  int   pf_backlog_peak;
  int   pf_no_entry;
  int   recomp_passed;
  int   promote_grants;
  int   promote_passed;
  int   window_checked;
  int   reads_first;      // reads granted ahead of a waiting write-path command
  int   wp_bounded;       // write-path commands granted ahead of a waiting read
  bit   ar_hold;          // AR and AW not ready, for the long-wait check
  int   fails_logged;
  int   fail_collisions;

  assign now = now_r;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int tag_key(input ds_tag_t tag);
    return int'({tag.kind, tag.index});
  endfunction

  function automatic logic [DS_DATA_W-1:0] random_line();
    logic [DS_DATA_W-1:0] value;
    for (int i = 0; i < DS_DATA_W / 32; i++) begin
      value[32*i +: 32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [BANK_IDX_W-1:0] bank_of(input logic [BURST_ADDR_W-1:0] burst);
    logic [DRAM_ADDR_W-1:0] addr;
    addr = {burst, 6'b0};
    return {addr[MAP_SUBCH_BIT], addr[MAP_RANK_BIT], addr[MAP_BANK_LSB +: MAP_BANK_W]};
  endfunction

  function automatic longint row_key(input logic [BURST_ADDR_W-1:0] burst);
    logic [DRAM_ADDR_W-1:0] addr;
    addr = {burst, 6'b0};
    return longint'({bank_of(burst), addr[MAP_ROW_LSB +: MAP_ROW_W]});
  endfunction

  // Longer wait (now less the stamp, unsigned, right up to 1,023 cycles);
  // equal waits go to the lower candidate index
  function automatic bit older(input logic [AGE_W-1:0] a, input logic [AGE_W-1:0] b);
    logic [AGE_W-1:0] wait_a;
    logic [AGE_W-1:0] wait_b;
    wait_a = now_r - a;
    wait_b = now_r - b;
    return wait_a > wait_b;
  endfunction

  // Reference RS(10,8) check symbols, written from the code definition
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] p;
    logic [7:0] x;
    p = 0;
    x = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) p ^= x;
      x = {x[6:0], 1'b0} ^ (x[7] ? 8'h1D : 8'h00);
    end
    return p;
  endfunction

  // Locator alpha^(9-k) of codeword position k
  function automatic logic [7:0] locator(input int k);
    logic [7:0] value;
    value = 8'h01;
    for (int i = 0; i < 9 - k; i++) value = gf_mul(value, 8'h02);
    return value;
  endfunction

  // Burst bits of device d (0..9) in codeword j
  function automatic logic [7:0] symbol(input logic [DS_DATA_W-1:0] data,
                                        input logic [DS_USER_W-1:0] user,
                                        input int j, input int d);
    logic [3:0] low;
    logic [3:0] high;
    if (d < 8) begin
      low  = data[32*(2*j) + 4*d +: 4];
      high = data[32*(2*j+1) + 4*d +: 4];
    end else begin
      low  = user[8*(2*j) + 4*(d-8) +: 4];
      high = user[8*(2*j+1) + 4*(d-8) +: 4];
    end
    return {high, low};
  endfunction

  // Remainder of m(x) x^2 by g(x) = (x - 1)(x - 2) = x^2 + 3x + 2
  function automatic logic [DS_USER_W-1:0] ref_user(input logic [DS_DATA_W-1:0] data,
                                                    input logic [GRANULES-1:0] poison);
    logic [DS_USER_W-1:0] user;
    user = '0;
    for (int j = 0; j < CODEWORDS; j++) begin
      logic [7:0] r1;
      logic [7:0] r0;
      r1 = 0;
      r0 = 0;
      for (int d = 0; d < 8; d++) begin
        logic [7:0] feedback;
        feedback = symbol(data, '0, j, d) ^ r1;
        r1 = r0 ^ gf_mul(feedback, 8'd3);
        r0 = gf_mul(feedback, 8'd2);
      end
      if (poison[j]) begin
        r1 ^= POISON_E;
        r0 ^= POISON_E;
      end
      user[8*(2*j) + 0 +: 4]   = r1[3:0];
      user[8*(2*j+1) + 0 +: 4] = r1[7:4];
      user[8*(2*j) + 4 +: 4]   = r0[3:0];
      user[8*(2*j+1) + 4 +: 4] = r0[7:4];
    end
    return user;
  endfunction

  // ==========================================================================
  // Request generation
  // ==========================================================================

  function automatic bit burst_free(input logic [BURST_ADDR_W-1:0] burst);
    return !burst_owner.exists(longint'(burst));
  endfunction

  // Directed requests: a given burst, a background recompaction command
  bit                      force_burst;
  logic [BURST_ADDR_W-1:0] forced_burst;
  bit                      force_recomp;

  function automatic bit tag_in_use(input int r, input int key);
    if (outstanding.exists(key)) return 1'b1;
    foreach (queue_q[r][i]) begin
      if (tag_key(queue_q[r][i].req.tag) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic make_request(input int r, input bit write);
    item_t                  item;
    logic [BURST_ADDR_W-1:0] burst;
    int                     tries;
    tries = 0;
    do begin
      burst = use_hot ? hot_pool[$urandom_range(HOT - 1)] : burst_pool[$urandom_range(POOL - 1)];
      if (force_burst) burst = forced_burst;
      tries++;
    end while (!burst_free(burst) && tries < 50);
    if (!burst_free(burst)) return;

    item.req            = '0;
    item.req.write      = write;
    item.req.burst      = burst;
    item.req.tag.kind   = (r == BG_REQ) ? TAG_SCRUB : tag_kind_e'(r);
    item.req.tag.index  = TAG_IDX_W'(tag_next[r]);
    item.req.background = (r == BG_REQ);
    item.req.age        = now_r;
    // Recompaction commands take the class and age of a waiting demand
    // request, which may be far older than the command
    if (recomp_mix && r == 3) begin
      item.req.tag.kind   = TAG_RECOMP;
      item.req.background = $urandom_range(1);
      item.req.age        = now_r - AGE_W'(item.req.background ? $urandom_range(40)
                                                               : $urandom_range(300));
    end
    // Recompaction and scrub rewrites in the background class at their own
    // age, promoted by the arbiter's inputs
    if ((promote_mix || force_recomp) && r == 3) begin
      item.req.tag.kind   = TAG_RECOMP;
      item.req.background = 1'b1;
      item.req.age        = now_r - AGE_W'($urandom_range(40));
    end
    if (promote_mix && r == 1) begin
      item.req.background = $urandom_range(1);
      item.req.age        = now_r - AGE_W'($urandom_range(40));
    end
    // Prefetch fills from the descriptor cache, background unless promoted
    if (pf_mix && r == 2 && !write && $urandom_range(99) < 40) begin
      item.req.tag.kind   = TAG_PF;
      item.req.background = $urandom_range(9) != 0;
    end
    if (stream_mode && r == 2) begin
      item.req.tag.kind   = TAG_PF;
      item.req.background = 1'b1;
    end
    item.req.ignore     = '0;
    item.req.hole       = '0;
    if (mask_mix && !write) begin
      if ($urandom_range(1)) item.req.ignore = GRANULES'($urandom);
      if ($urandom_range(1)) item.req.hole   = GRANULES'($urandom);
    end
    item.req.poison     = (write && $urandom_range(7) == 0) ? GRANULES'($urandom) : '0;
    item.wdata          = write ? random_line() : '0;
    item.fault          = FAULT_NONE;
    item.fault_device   = 0;
    item.issued_cycle   = -1;
    if (!write) begin
      item.expect_data = memory.exists(longint'(burst)) ? memory[longint'(burst)] : '0;
    end else begin
      item.expect_data = item.wdata;
    end
    // a tag still outstanding, as under withheld responses, is passed over
    for (int n = 0; n < 256 && tag_in_use(r, tag_key(item.req.tag)); n++) begin
      tag_next[r] = (tag_next[r] + 1) % 256;
      item.req.tag.index = TAG_IDX_W'(tag_next[r]);
    end
    if (tag_in_use(r, tag_key(item.req.tag))) return;
    tag_next[r] = (tag_next[r] + 1) % 256;
    burst_owner[longint'(burst)] = tag_key(item.req.tag);
    queue_q[r].push_back(item);
  endtask

  // ==========================================================================
  // Requester drive
  // ==========================================================================

  // queue_q holds each requester's requests not yet granted, oldest first;
  // the first taken[r] of them sit in the arbiter's entry
  int taken[REQ];

  task automatic drive_requests();
    for (int r = 0; r < REQ; r++) begin
      req_valid[r] <= (queue_q[r].size() > taken[r]);
      req[r]       <= (queue_q[r].size() > taken[r]) ? queue_q[r][taken[r]].req : '0;
      req_wdata[r] <= (queue_q[r].size() > taken[r]) ? queue_q[r][taken[r]].wdata : '0;
    end
  endtask

  // ==========================================================================
  // Arbitration reference
  // ==========================================================================

  int                    share_model;
  int                    wp_pass_model;   // cycles a write-path command waited since its last grant
  bit                    bg_slot_expect_m;
  bit                    bg_slot_check_m;
  bit                    bg_window[$];
  bit                    last_issue_valid;
  logic [BANK_IDX_W-1:0] last_issue_bank;

  // Background order: prefetch fills, then the rest, then scrub
  function automatic int bg_rank(input ds_req_t q);
    return (q.tag.kind == TAG_PF) ? 0 : (q.tag.kind == TAG_SCRUB) ? 2 : 1;
  endfunction

  // Promotion inputs as the arbiter's registers hold them: the values seen
  // at the previous edge
  bit               promote_recomp_m;
  logic [AGE_W-1:0] promote_recomp_age_m;
  bit               promote_scrub_m;
  logic [AGE_W-1:0] promote_scrub_age_m;

  function automatic ds_req_t effective(input ds_req_t q);
    ds_req_t e;
    e = q;
    if (promote_recomp_m && q.tag.kind == TAG_RECOMP) begin
      e.background = 1'b0;
      e.age        = promote_recomp_age_m;
    end else if (promote_scrub_m && q.tag.kind == TAG_RMW && q.background) begin
      e.background = 1'b0;
      e.age        = promote_scrub_age_m;
    end
    return e;
  endfunction

  // Write path: the burst writer's demand commands, which go after the
  // other demand commands until write-path commands have waited WP_BOUND - 1
  // cycles since the last write-path grant
  localparam int WP_BOUND = 16;

  function automatic bit write_path(input int r);
    return head_req[r].tag.kind == TAG_RMW && !head_req[r].background;
  endfunction

  // Eligible: valid, and not in the bank the previous command went to,
  // which the row-hammer count needs two cycles apart
  task automatic check_grant();
    ds_req_t req[REQ];
    int  granted;
    int  grants;
    int  best_demand;
    int  best_read;
    int  best_wp;
    int  best_background;
    bit  demand_any;
    bit  demand_waiting;
    bit  wp_held;
    bit  background_any;
    int  expect_index;
    grants          = 0;
    granted         = -1;
    best_demand     = -1;
    best_read       = -1;
    best_wp         = -1;
    best_background = -1;
    for (int r = 0; r < REQ; r++) req[r] = effective(head_req[r]);
    for (int r = 0; r < REQ; r++) begin
      if (head_take[r]) begin
        grants++;
        granted = r;
      end
    end
    if (grants > 1 && check_order) fail("more than one request taken in one cycle");
    // two in one cycle: one issued, one moved aside behind its held row
    if (grants > 1) two_taken++;

    for (int r = 0; r < REQ; r++) begin
      if (!head_valid[r]) continue;
      if (last_issue_valid && bank_of(req[r].burst) == last_issue_bank) continue;
      if (req[r].background) begin
        if (best_background < 0 || bg_rank(req[r]) < bg_rank(req[best_background])
            || (bg_rank(req[r]) == bg_rank(req[best_background])
                && older(req[r].age, req[best_background].age))) begin
          best_background = r;
        end
      end else if (write_path(r)) begin
        if (best_wp < 0 || older(req[r].age, req[best_wp].age)) best_wp = r;
      end else begin
        if (best_read < 0 || older(req[r].age, req[best_read].age)) best_read = r;
      end
    end
    best_demand    = (best_read >= 0 && !(best_wp >= 0 && wp_pass_model == WP_BOUND - 1))
                     ? best_read : best_wp;
    demand_any     = (best_demand >= 0);
    background_any = (best_background >= 0);
    // Demand waits when a demand command is valid at a requester or held
    // aside behind its row, eligible or not. Background then takes only its
    // share, also in a cycle in which no demand command can go.
    demand_waiting = 1'b0;
    for (int r = 0; r < REQ; r++) begin
      if (head_valid[r] && !req[r].background) demand_waiting = 1'b1;
    end
    for (int c = REQ; c < $bits(dut.cand_valid); c++) begin
      if (dut.cand_valid[c] && !dut.cand_background[c]) demand_waiting = 1'b1;
    end

    if (check_order) begin
      if (background_any && (!demand_waiting || share_model == 7)) begin
        expect_index = best_background;
      end else begin
        expect_index = best_demand;
      end
      if (expect_index != granted) begin
        fail($sformatf("granted requester %0d, expected %0d (share %0d)", granted, expect_index,
                       share_model));
      end
    end
    // The statistics pulse is registered: it tells of the previous grant
    if (bg_slot_check_m && stat_bg_slot != bg_slot_expect_m) begin
      fail("background slot pulse differs from the share rule");
    end
    // counted when its pulse is due, so that a reset drops both
    if (bg_slot_check_m && bg_slot_expect_m) bg_grants_model++;
    bg_slot_check_m  = check_order;
    bg_slot_expect_m = check_order && expect_index == best_background && background_any
                       && demand_waiting;

    // Recompaction in the demand class, and the background share seen
    // over every eight grants made while demand waits
    if (granted == 3 && recomp_mix && !req[3].background) begin
      bit passed;
      recomp_demand++;
      passed = 1'b0;
      for (int r = 0; r < REQ; r++) begin
        if (r != 3 && head_valid[r] && !req[r].background && older(req[3].age, req[r].age)) begin
          passed = 1'b1;
        end
      end
      if (passed) recomp_passed++;
    end
    // A promoted command granted ahead of younger demand
    if (granted >= 0 && head_req[granted].background && !req[granted].background) begin
      bit passed;
      promote_grants++;
      passed = 1'b0;
      for (int r = 0; r < REQ; r++) begin
        if (r != granted && head_valid[r] && !req[r].background
            && older(req[granted].age, req[r].age)) begin
          passed = 1'b1;
        end
      end
      if (passed) promote_passed++;
    end
    if (check_order && granted >= 0) begin
      if (demand_any) begin
        int background_count;
        bg_window.push_back(req[granted].background);
        if (bg_window.size() > 8) void'(bg_window.pop_front());
        background_count = 0;
        foreach (bg_window[i]) background_count += bg_window[i];
        if (background_count > 1) fail("background took two of eight slots while demand waited");
        if (bg_window.size() == 8) window_checked++;
      end else begin
        bg_window.delete();
      end
    end

    // A prefetch fill taken ahead of an older background request
    if (granted >= 0 && req[granted].background && req[granted].tag.kind == TAG_PF) begin
      for (int r = 0; r < REQ; r++) begin
        if (r != granted && head_valid[r] && req[r].background && older(req[r].age, req[granted].age)
            && !(last_issue_valid && bank_of(req[r].burst) == last_issue_bank)) begin
          pf_first++;
          break;
        end
      end
    end

    if (granted >= 0 && check_order && best_read >= 0 && best_wp >= 0) begin
      if (granted == best_read) reads_first++;
      if (granted == best_wp) wp_bounded++;
    end
    // counted while a write-path command waits, eligible or not, at the
    // burst writer's port or held aside behind its row
    wp_held = 1'b0;
    for (int c = REQ; c < $bits(dut.cand_valid); c++) begin
      if (dut.cand_valid[c] && dut.cand_write_path[c]) wp_held = 1'b1;
    end
    if (!((head_valid[1] && write_path(1)) || wp_held) || (granted >= 0 && granted == best_wp)) begin
      wp_pass_model = 0;
    end else if (wp_pass_model != WP_BOUND - 1) begin
      wp_pass_model++;
    end

    if (granted >= 0) begin
      if (req[granted].background) begin
        share_model = 0;
      end else if (background_any && share_model != 7) begin
        share_model++;
      end
      last_issue_valid = 1'b1;
      last_issue_bank  = bank_of(req[granted].burst);
    end else begin
      last_issue_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // DRAM model
  // ==========================================================================

  typedef struct {
    logic [DS_ID_W-1:0]      id;
    logic [BURST_ADDR_W-1:0] burst;
    int                      due;
  } pend_t;

  // Due cycle of a response withheld until release_held()
  localparam int HELD_DUE = 32'h7FFF_FFFF;

  pend_t                  read_pend[$];
  pend_t                  write_pend[$];
  pend_t                  aw_q[$];
  logic [DS_DATA_W+DS_USER_W-1:0] w_q[$];
  bit                     id_out[int];

  logic                   r_active;
  logic                   b_active;

  task automatic present_read();
    int pick;
    int choices[$];
    for (int i = 0; i < read_pend.size(); i++) begin
      if (read_pend[i].due <= cycle) choices.push_back(i);
    end
    if (choices.size() == 0) return;
    pick = choices[$urandom_range(choices.size() - 1)];
    begin
      pend_t                  entry;
      logic [DS_DATA_W-1:0]   data;
      logic [DS_USER_W-1:0]   user;
      int                     key;
      entry = read_pend[pick];
      read_pend.delete(pick);
      data = memory.exists(longint'(entry.burst)) ? memory[longint'(entry.burst)] : '0;
      user = memory_user.exists(longint'(entry.burst)) ? memory_user[longint'(entry.burst)] : '0;
      rresp <= RESP_OKAY;
      key = burst_owner[longint'(entry.burst)];
      r_key_presented = key;
      case (outstanding[key].fault)
        FAULT_DEVICE: begin
          int d;
          d = outstanding[key].fault_device;
          for (int b = 0; b < 16; b++) begin
            data[32*b + 4*d +: 4] = data[32*b + 4*d +: 4] ^ 4'h5;
          end
        end
        FAULT_TWO_DEVICES: begin
          data[32*0 + 4*1 +: 4] = data[32*0 + 4*1 +: 4] ^ 4'h3;
          data[32*2 + 4*6 +: 4] = data[32*2 + 4*6 +: 4] ^ 4'h9;
        end
        FAULT_BUS: rresp <= RESP_SLVERR;
        default: ;
      endcase
      rvalid   <= 1'b1;
      rid      <= entry.id;
      rdata    <= data;
      ruser    <= user;
      r_active <= 1'b1;
    end
  endtask

  task automatic present_write();
    int pick;
    int choices[$];
    for (int i = 0; i < write_pend.size(); i++) begin
      if (write_pend[i].due <= cycle) choices.push_back(i);
    end
    if (choices.size() == 0) return;
    pick = choices[$urandom_range(choices.size() - 1)];
    bvalid   <= 1'b1;
    bid      <= write_pend[pick].id;
    bresp    <= RESP_OKAY;
    b_key_presented = burst_owner[longint'(write_pend[pick].burst)];
    b_active <= 1'b1;
    write_pend.delete(pick);
  endtask

  // ==========================================================================
  // Response checks
  // ==========================================================================

  bit       err_expect;
  err_rec_t err_model;
  err_rec_t fail_q[$];
  int       fail_due[$];
  int       corr_count[int];
  bit       failed_model[int];

  task automatic check_response();
    int    key;
    item_t item;
    key = tag_key(rsp.tag);
    if (!outstanding.exists(key)) begin
      fail($sformatf("response with unknown tag %0d", key));
      return;
    end
    item = outstanding[key];
    if (!down_done.exists(key)) fail($sformatf("response of tag %0d before its R or B", key));
    down_done.delete(key);
    if (rsp.write != item.req.write) fail("response write flag wrong");
    if (rsp.burst != item.req.burst) fail("response burst wrong");
    err_expect = 1'b0;
    err_model  = '0;
    err_model.dram_addr = {item.req.burst, 6'b0};
    if (!item.req.write) begin
      case (item.fault)
        FAULT_NONE: begin
          if (rsp.bus_error || rsp.uncorr != 0 || rsp.corrected || rsp.poisoned != 0) begin
            fail("clean read reported an error");
          end
          if (rsp_data != item.expect_data) fail("read data differs");
        end
        FAULT_DEVICE: begin
          logic [DRAM_ADDR_W-1:0] addr;
          logic [GRANULES-1:0]    live;
          addr = {item.req.burst, 6'b0};
          // The fault reaches every codeword. Ignored codewords are never
          // corrected and return uncorrectable; with no live codeword outside
          // the ignore mask every hole with errors is left out likewise, and
          // nothing is corrected, counted or logged (Interface specification,
          // section 4.9).
          live = ~item.req.ignore & ~item.req.hole;
          if (live == '0) begin
            if (rsp.corrected || rsp.uncorr != '1 || rsp.uncorr_checked || rsp.poisoned != '0) begin
              fail($sformatf("device fault with ignore %h hole %h: corrected %0b uncorr %h checked %0b poisoned %h, expected 0 ff 0 00",
                             item.req.ignore, item.req.hole, rsp.corrected, rsp.uncorr,
                             rsp.uncorr_checked, rsp.poisoned));
            end
            masked_seen++;
          end else begin
            if (!rsp.corrected || rsp.uncorr != item.req.ignore || rsp.uncorr_checked
                || rsp.poisoned != '0) begin
              fail($sformatf("device fault with ignore %h hole %h: corrected %0b uncorr %h checked %0b poisoned %h, expected 1 %h 0 00",
                             item.req.ignore, item.req.hole, rsp.corrected, rsp.uncorr,
                             rsp.uncorr_checked, rsp.poisoned, item.req.ignore));
            end
            if (rsp.device != DEV_IDX_W'(item.fault_device)) fail("corrected device wrong");
            for (int g = 0; g < GRANULES; g++) begin
              if (!item.req.ignore[g] && rsp_data[64*g +: 64] != item.expect_data[64*g +: 64]) begin
                fail($sformatf("corrected data differs in granule %0d (ignore %h hole %h)", g,
                               item.req.ignore, item.req.hole));
              end
            end
            if (item.req.ignore != '0 || item.req.hole != '0) masked_seen++;
            err_expect         = 1'b1;
            err_model.kind     = ERR_CORRECTED;
            err_model.device   = ALL_DEV_W'(addr[MAP_SUBCH_BIT] * 20 + addr[MAP_RANK_BIT] * 10
                                            + item.fault_device);
            err_model.syndrome = {8'h55, gf_mul(8'h55, locator(item.fault_device))};
            corrected_seen++;
            // The burst that takes a device to the limit is named by its
            // failure record
            corr_count[int'(err_model.device)] = corr_count.exists(int'(err_model.device))
                                                 ? corr_count[int'(err_model.device)] + 1 : 1;
            if (corr_limit != 0 && corr_count[int'(err_model.device)] >= int'(corr_limit)
                && !failed_model.exists(int'(err_model.device))) begin
              err_rec_t failure;
              failure      = err_model;
              failure.kind = ERR_DEV_FAILED;
              fail_q.push_back(failure);
              fail_due.push_back(cycle + 2);
              failed_model[int'(err_model.device)] = 1'b1;
            end
          end
        end
        FAULT_TWO_DEVICES: begin
          if (rsp.uncorr == 0) fail("two-device fault not reported uncorrectable");
          err_expect         = 1'b1;
          err_model.kind     = ERR_UNCORRECTABLE;
          err_model.syndrome = {8'h03, gf_mul(8'h03, locator(1))};
          uncorr_seen++;
        end
        FAULT_BUS: begin
          if (!rsp.bus_error) fail("bus error not reported");
          err_expect     = 1'b1;
          err_model.kind = ERR_DS_RESP;
          bus_seen++;
        end
        default: ;
      endcase
    end else if (rsp.bus_error) begin
      fail("write reported a bus error");
    end
    outstanding.delete(key);
    burst_owner.delete(longint'(item.req.burst));
    completed++;
  endtask

  // ==========================================================================
  // Row activations since the row's last refresh
  // ==========================================================================

  // The low-threshold phase starts from reset, so no table clear falls
  // inside it (threshold x 65 x tRC is far longer than the phase). Its rows
  // never fill a bank table, so every estimate is exact and a refresh comes
  // exactly at the threshold.
  task automatic count_activation(input logic [BURST_ADDR_W-1:0] burst);
    longint key;
    key = row_key(burst);
    row_count[key] = row_count.exists(key) ? row_count[key] + 1 : 1;
    if (row_count[key] > row_peak) row_peak = row_count[key];
    if (row_count[key] > int'(rh_threshold)) begin
      fail($sformatf("row %h activated %0d times since its refresh, threshold %0d", key, row_count[key],
                     rh_threshold));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && nrr_valid && nrr_ready) begin
      longint key;
      key = longint'({nrr_subch, nrr_rank, nrr_bank, nrr_row});
      if (!row_count.exists(key) || row_count[key] < int'(rh_threshold)) begin
        fail("refresh requested before the row reached the threshold");
      end
      row_count.delete(key);
      refreshes++;
    end
    nrr_ready <= ($urandom_range(99) < nrr_percent);
  end

  // ==========================================================================
  // Main clocked process
  // ==========================================================================

  int ar_expect_cycle;
  int ar_expect_tag;
  int r_take_cycle;
  int r_take_key;

  always @(posedge clk) begin
    if (!rst_n) begin
      promote_recomp_m = 1'b0;
      promote_scrub_m  = 1'b0;
      bg_slot_check_m  = 1'b0;
      wp_pass_model    = 0;
      rvalid          <= 1'b0;
      bvalid          <= 1'b0;
      r_active        <= 1'b0;
      b_active        <= 1'b0;
      awready         <= 1'b0;
      wready          <= 1'b0;
      arready         <= 1'b0;
      err_expect      = 1'b0;
      ar_expect_cycle = -1;
      r_take_cycle    = -1;
    end else begin
      // Record of the previous response
      if (err_expect) begin
        if (!err_valid) begin
          fail($sformatf("response record kind %0d missing", err_model.kind));
        end else if (err_rec != err_model) begin
          fail($sformatf("response record %p, expected %p", err_rec, err_model));
        end
      end else if (err_valid) begin
        fail($sformatf("unexpected error record %p", err_rec));
      end
      err_expect = 1'b0;

      // Failure record two cycles after the response that reached the limit,
      // beside the record of the next response
      if (fail_valid) begin
        if (fail_q.size() == 0 || fail_due[0] != cycle) begin
          fail($sformatf("failure record %p not due in this cycle", fail_rec));
        end else begin
          if (fail_rec != fail_q[0]) begin
            fail($sformatf("failure record %p, expected %p", fail_rec, fail_q[0]));
          end
          void'(fail_q.pop_front());
          void'(fail_due.pop_front());
          fails_logged++;
          if (err_valid) fail_collisions++;
        end
      end
      if (fail_q.size() != 0 && fail_due[0] < cycle) begin
        fail($sformatf("failure record %p missing", fail_q[0]));
        void'(fail_q.pop_front());
        void'(fail_due.pop_front());
      end

      // responses, with the one-cycle clean latency
      if (rsp_valid) begin
        if (r_take_cycle == cycle - 1 && !rsp.write && tag_key(rsp.tag) != r_take_key
            && outstanding.exists(r_take_key) && outstanding[r_take_key].fault == FAULT_NONE
            && check_order && fault_percent == 0) begin
          fail("clean read response not one cycle after R");
        end
        check_response();
      end else if (r_take_cycle == cycle - 1 && check_order && fault_percent == 0
                   && outstanding.exists(r_take_key) && outstanding[r_take_key].fault == FAULT_NONE) begin
        fail("clean read response late");
      end
      if (stat_bg_slot && bg_slot_check_m) bg_slot_pulses++;

      // request handshakes
      check_grant();
      promote_recomp_m     = promote_recomp;
      promote_recomp_age_m = promote_recomp_age;
      promote_scrub_m      = promote_scrub;
      promote_scrub_age_m  = promote_scrub_age;
      if (ar_expect_cycle >= 0 && ar_expect_cycle == cycle - 1 && check_order) begin
        if (!arvalid && !awvalid) fail("no AR or AW one cycle after the request handshake");
      end
      ar_expect_cycle = -1;
      for (int r = 0; r < REQ; r++) begin
        // the entry: one request at most, and the head is the oldest taken
        if (req_valid[r] && req_ready[r]) taken[r]++;
        if (taken[r] > 1) fail($sformatf("requester %0d: a second request taken into a full entry", r));
        if (head_valid[r] != (taken[r] != 0)) begin
          fail($sformatf("requester %0d: head valid %0b with %0d taken", r, head_valid[r], taken[r]));
        end
        if (head_valid[r] && taken[r] != 0 && head_req[r] != queue_q[r][0].req) begin
          fail($sformatf("requester %0d: head differs from the oldest request taken", r));
        end
        if (head_take[r] && !head_valid[r]) fail($sformatf("requester %0d: take without a head", r));
        if (head_take[r] && head_valid[r]) begin
          item_t item;
          taken[r]--;
          item = queue_q[r].pop_front();
          item.issued_cycle = cycle;
          if (!item.req.write && $urandom_range(99) < fault_percent) begin
            int kind;
            kind = $urandom_range(2);
            // the two-device fault's record is modelled without masks
            if (kind == 1 && (item.req.ignore | item.req.hole) != '0) kind = 0;
            item.fault        = (kind == 0) ? FAULT_DEVICE : (kind == 1) ? FAULT_TWO_DEVICES : FAULT_BUS;
            item.fault_device = $urandom_range(7);
            // one faulty device per subchannel and rank, so erasure keeps
            // correcting it once the device has failed
            if (fixed_device) begin
              logic [DRAM_ADDR_W-1:0] addr;
              addr = {item.req.burst, 6'b0};
              item.fault_device = 2 + 2 * addr[MAP_SUBCH_BIT] + addr[MAP_RANK_BIT];
            end
          end
          outstanding[tag_key(item.req.tag)] = item;
          issued++;
          if (stream_mode) begin
            stream_grants++;
            if (r == 0) begin
              stream_lines++;
              // one descriptor per segment of eight lines, at most 16 fills
              // waiting as in the prefetch entries
              if (stream_lines % 8 == 0) begin
                if (pf_backlog < 16) pf_backlog++;
                else pf_no_entry++;
              end
            end
            if (r == 2) stream_fills++;
            if (r == 4) stream_scrubs++;
          end
          if (!arvalid && !awvalid) ar_expect_cycle = cycle;
        end
      end

      // address channels
      if (arvalid && arready) begin
        pend_t entry;
        if (id_out.exists(int'(arid))) fail("AR ID already outstanding");
        id_out[int'(arid)] = 1'b1;
        if (id_seen.exists(int'(arid))) id_reused++;
        id_seen[int'(arid)] = 1;
        if (arlen != 0 || arsize != 3'd6 || arburst != 2'b01) fail("AR burst fields wrong");
        if (araddr[5:0] != 0) fail("AR address not burst aligned");
        entry.id    = arid;
        entry.burst = araddr[DRAM_ADDR_W-1:6];
        count_activation(entry.burst);
        entry.due   = cycle + $urandom_range(lat_min, lat_max);
        if (hold_left > 0) begin
          entry.due = HELD_DUE;
          hold_left--;
          held_count++;
        end
        if (burst_owner.exists(longint'(entry.burst))) begin
          if (outstanding[burst_owner[longint'(entry.burst)]].req.write) fail("AR for a write");
        end else begin
          fail("AR for a burst nobody requested");
        end
        read_pend.push_back(entry);
      end
      if (awvalid && awready) begin
        pend_t entry;
        if (id_out.exists(int'(awid))) fail("AW ID already outstanding");
        id_out[int'(awid)] = 1'b1;
        if (id_seen.exists(int'(awid))) id_reused++;
        id_seen[int'(awid)] = 1;
        if (awlen != 0 || awsize != 3'd6 || awburst != 2'b01) fail("AW burst fields wrong");
        entry.id    = awid;
        entry.burst = awaddr[DRAM_ADDR_W-1:6];
        count_activation(entry.burst);
        entry.due   = 0;
        if (hold_left > 0) begin
          entry.due = HELD_DUE;
          hold_left--;
          held_count++;
        end
        aw_q.push_back(entry);
      end
      if (wvalid && wready) begin
        if (wstrb != '1 || !wlast) fail("W strobes or last wrong");
        w_q.push_back({wuser, wdata});
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        pend_t                          entry;
        logic [DS_DATA_W+DS_USER_W-1:0] beat;
        int                             key;
        entry = aw_q.pop_front();
        beat  = w_q.pop_front();
        key   = burst_owner[longint'(entry.burst)];
        if (!outstanding.exists(key) || !outstanding[key].req.write) fail("AW for a read");
        else if (beat[DS_DATA_W-1:0] != outstanding[key].wdata) fail("W data differs from request");
        if (outstanding.exists(key)
            && beat[DS_DATA_W +: DS_USER_W] != ref_user(beat[DS_DATA_W-1:0], outstanding[key].req.poison)) begin
          fail("check bytes wrong");
        end
        memory[longint'(entry.burst)]      = beat[DS_DATA_W-1:0];
        // Poisoned writes are checked above and stored clean, so that later
        // reads of the burst stay free of faults they did not ask for
        memory_user[longint'(entry.burst)] = ref_user(beat[DS_DATA_W-1:0], '0);
        if (entry.due != HELD_DUE) entry.due = cycle + $urandom_range(lat_min, lat_max);
        write_pend.push_back(entry);
      end

      // read and write responses
      r_take_cycle = -1;
      if (rvalid && rready) begin
        id_out.delete(int'(rid));
        r_take_cycle = cycle;
        r_take_key   = r_key_presented;
        down_done[r_key_presented] = 1'b1;
      end
      if (bvalid && bready) begin
        id_out.delete(int'(bid));
        down_done[b_key_presented] = 1'b1;
      end
      if (!r_active || (rvalid && rready)) begin
        rvalid   <= 1'b0;
        r_active <= 1'b0;
        if (!down_busy || $urandom_range(3) != 0) present_read();
      end
      if (!b_active || (bvalid && bready)) begin
        bvalid   <= 1'b0;
        b_active <= 1'b0;
        if (!down_busy || $urandom_range(3) != 0) present_write();
      end
      arready <= !ar_hold && (!down_busy || ($urandom_range(2) != 0));
      awready <= !ar_hold && (!down_busy || ($urandom_range(2) != 0));
      wready  <= !down_busy || ($urandom_range(2) != 0);

      // new requests
      if (stream_mode) begin
        // demand line reads always waiting, scrub back to back, and the
        // prefetch fills that the streams' segments call for
        if (queue_q[0].size() < 3) make_request(0, 1'b0);
        if (queue_q[4].size() < 1) make_request(4, 1'b0);
        if (queue_q[2].size() < 1 && pf_backlog > 0) begin
          make_request(2, 1'b0);
          pf_backlog--;
        end
        if (pf_backlog > pf_backlog_peak) pf_backlog_peak = pf_backlog;
      end else begin
        for (int r = 0; r < REQ; r++) begin
          if (queue_q[r].size() < 3 && $urandom_range(99) < arrive_percent) begin
            make_request(r, $urandom_range(1));
          end
        end
      end
    end
    // a waiting slot comes and goes, and its age may be far older
    if (promote_mix) begin
      if ($urandom_range(15) == 0) promote_recomp <= !promote_recomp;
      if ($urandom_range(15) == 0) promote_scrub <= !promote_scrub;
      if ($urandom_range(7) == 0) promote_recomp_age <= now_r - AGE_W'($urandom_range(300));
      if ($urandom_range(7) == 0) promote_scrub_age <= now_r - AGE_W'($urandom_range(300));
    end else if (!promote_fixed) begin
      promote_recomp <= 1'b0;
      promote_scrub  <= 1'b0;
    end
    drive_requests();
  end


  // ==========================================================================
  // Response timing at the downstream port
  // ==========================================================================

  // Measured from the port signals alone. An AR handshake at edge e allows
  // RVALID from the cycle after it, first seen at edge e + 1; a B is allowed
  // from the cycle after both its AW and its W handshakes. A response seen
  // earlier than that breaks AXI4 and fails; one seen exactly then is counted
  // as earliest. An ID counts as reused at once when its next AR or AW
  // handshake comes within QUICK_REUSE cycles of the R or B handshake that
  // ended its previous command.
  localparam int QUICK_REUSE = 8;

  bit   mon_on;
  int   mon_ar_edge[int];     // by ID: edge of the AR handshake of its open read
  int   mon_wr_edge[int];     // by ID: edge by which AW and W of its open write were taken
  int   mon_aw_id[$];         // AW handshakes waiting for their W beat
  int   mon_aw_edge[$];
  int   mon_w_edge[$];        // W handshakes waiting for their AW
  int   mon_free_edge[int];   // by ID: edge of the R or B handshake that ended its last command
  bit   mon_quick[int];       // by ID: its open command reused the ID at once
  bit   mon_r_open;           // RVALID seen without its handshake at the previous edge
  bit   mon_b_open;
  int   early_r;
  int   early_b;
  int   early_quick;          // earliest responses to commands that reused their ID at once
  int   mon_r_count;
  int   mon_b_count;
  int   mon_reuse;
  int   quick_reuse;
  int   reuse_gap_min;
  int   id_out_peak;

  task automatic mon_reset();
    mon_ar_edge.delete();
    mon_wr_edge.delete();
    mon_aw_id.delete();
    mon_aw_edge.delete();
    mon_w_edge.delete();
    mon_free_edge.delete();
    mon_quick.delete();
    mon_r_open    = 1'b0;
    mon_b_open    = 1'b0;
    early_r       = 0;
    early_b       = 0;
    early_quick   = 0;
    mon_r_count   = 0;
    mon_b_count   = 0;
    mon_reuse     = 0;
    quick_reuse   = 0;
    reuse_gap_min = -1;
    id_out_peak   = 0;
  endtask

  task automatic mon_command(input int id);
    int gap;
    mon_quick[id] = 1'b0;
    if (mon_free_edge.exists(id)) begin
      gap = cycle - mon_free_edge[id];
      mon_reuse++;
      if (reuse_gap_min < 0 || gap < reuse_gap_min) reuse_gap_min = gap;
      if (gap <= QUICK_REUSE) begin
        quick_reuse++;
        mon_quick[id] = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && mon_on) begin
      // responses first: a response of this edge may not lean on a handshake of this edge
      if (rvalid && !mon_r_open) begin
        mon_r_count++;
        if (!mon_ar_edge.exists(int'(rid))) begin
          fail($sformatf("RVALID for ID %0d before its AR handshake", rid));
        end else if (cycle == mon_ar_edge[int'(rid)] + 1) begin
          early_r++;
          if (mon_quick[int'(rid)]) early_quick++;
        end
      end
      if (bvalid && !mon_b_open) begin
        mon_b_count++;
        if (!mon_wr_edge.exists(int'(bid))) begin
          fail($sformatf("BVALID for ID %0d before its AW and W handshakes", bid));
        end else if (cycle == mon_wr_edge[int'(bid)] + 1) begin
          early_b++;
          if (mon_quick[int'(bid)]) early_quick++;
        end
      end
      mon_r_open = rvalid && !rready;
      mon_b_open = bvalid && !bready;
      if (rvalid && rready) begin
        mon_ar_edge.delete(int'(rid));
        mon_free_edge[int'(rid)] = cycle;
      end
      if (bvalid && bready) begin
        mon_wr_edge.delete(int'(bid));
        mon_free_edge[int'(bid)] = cycle;
      end
      // then the commands of this edge
      if (arvalid && arready) begin
        mon_command(int'(arid));
        mon_ar_edge[int'(arid)] = cycle;
      end
      if (awvalid && awready) begin
        mon_command(int'(awid));
        mon_aw_id.push_back(int'(awid));
        mon_aw_edge.push_back(cycle);
      end
      if (wvalid && wready) mon_w_edge.push_back(cycle);
      while (mon_aw_id.size() != 0 && mon_w_edge.size() != 0) begin
        int id;
        int aw_edge;
        int w_edge;
        id      = mon_aw_id.pop_front();
        aw_edge = mon_aw_edge.pop_front();
        w_edge  = mon_w_edge.pop_front();
        mon_wr_edge[id] = (aw_edge > w_edge) ? aw_edge : w_edge;
      end
      if (mon_ar_edge.size() + mon_wr_edge.size() + mon_aw_id.size() > id_out_peak) begin
        id_out_peak = mon_ar_edge.size() + mon_wr_edge.size() + mon_aw_id.size();
      end
    end else begin
      mon_r_open = 1'b0;
      mon_b_open = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Reset under traffic: the DRAM model and the requesters are reset with
  // the block, so everything in flight is dropped. Requests wait at the
  // requesters so that one is offered in the first cycle after reset.
  task automatic reset_under_traffic();
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    read_pend.delete();
    write_pend.delete();
    aw_q.delete();
    w_q.delete();
    id_out.delete();
    outstanding.delete();
    down_done.delete();
    burst_owner.delete();
    for (int r = 0; r < REQ; r++) begin
      queue_q[r].delete();
      taken[r] = 0;
    end
    share_model      = 0;
    wp_pass_model    = 0;
    bg_slot_check_m  = 1'b0;
    last_issue_valid = 1'b0;
    bg_window.delete();
    fail_q.delete();
    fail_due.delete();
    corr_count.delete();
    failed_model.delete();
    for (int r = 0; r < REQ; r++) make_request(r, r[0]);
    @(posedge clk);
    rst_n <= 1'b1;
    resets++;
  endtask

  // A demand read held at the arbiter for HOLD cycles while the AR queue is
  // full, then offered beside younger demand reads and a younger
  // write-path read: it must be granted first. HOLD lies above 512 cycles,
  // where a signed difference of stamps calls the held read the youngest.
  int long_waits;
  int long_orders;

  // Issue order seen at the downstream port, as tag keys
  int issue_keys[$];

  always @(posedge clk) begin
    if (rst_n && dut.issue) issue_keys.push_back(tag_key(dut.issue_req.tag));
  end

  function automatic int issue_place(input int key);
    foreach (issue_keys[i]) begin
      if (issue_keys[i] == key) return i;
    end
    return -1;
  endfunction

  // Expected issue order of directed requests, oldest first, checked on the
  // keys issued since the mark
  task automatic check_issue_order(input string name, input int keys[$]);
    int place[$];
    foreach (keys[i]) begin
      place.push_back(issue_place(keys[i]));
      if (place[i] < 0) begin
        fail($sformatf("%s: request %0d of the expected order never issued", name, i));
        return;
      end
    end
    for (int i = 1; i < keys.size(); i++) begin
      if (place[i] < place[i-1]) begin
        fail($sformatf("%s: request %0d issued before the older request %0d", name, i, i - 1));
        return;
      end
    end
    long_orders++;
  endtask

  // The AR queue filled by two reads behind a port that takes none
  task automatic block_reads(input string name);
    int waited;
    ar_hold = 1'b1;
    repeat (2) @(posedge clk);
    make_request(2, 1'b0);
    make_request(2, 1'b0);
    waited = 0;
    while (queue_q[2].size() != 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (queue_q[2].size() != 0) fail($sformatf("%s: the AR queue did not take two reads", name));
  endtask

  // A background recompaction command promoted at the age of a waiting slot
  // and a demand read 200 cycles apart both wait at the port for HOLD
  // cycles, past where the waits saturate (with 3,000 cycles, stamps taken
  // modulo 1,024 would put the younger first). A younger read then arrives
  // and the port opens. The older
  // of the slot's age and the read's age goes first, then the other, then
  // the younger read (Interface specification, section 3.4).
  task automatic promoted_long_wait(input int hold, input bit slot_first);
    int keys[$];
    int read_key;
    int recomp_key;
    arrive_percent = 0;
    check_order    = 1'b0;
    block_reads("promoted long wait");
    if (!slot_first) begin
      make_request(0, 1'b0);
      read_key = tag_key(queue_q[0][0].req.tag);
      repeat (200) @(posedge clk);
    end
    promote_fixed      = 1'b1;
    promote_recomp     <= 1'b1;
    promote_recomp_age <= now_r;
    @(posedge clk);
    force_recomp = 1'b1;
    make_request(3, 1'b0);
    force_recomp = 1'b0;
    recomp_key = tag_key(queue_q[3][0].req.tag);
    if (slot_first) begin
      repeat (200) @(posedge clk);
      make_request(0, 1'b0);
      read_key = tag_key(queue_q[0][0].req.tag);
    end
    repeat (hold) @(posedge clk);
    if (queue_q[0].size() != 1 || queue_q[3].size() != 1) begin
      fail("promoted long wait: a held request left before the port took one");
    end
    make_request(2, 1'b0);
    keys.push_back(slot_first ? recomp_key : read_key);
    keys.push_back(slot_first ? read_key : recomp_key);
    keys.push_back(tag_key(queue_q[2][0].req.tag));
    repeat (2) @(posedge clk);
    issue_keys.delete();
    ar_hold = 1'b0;
    drain();
    check_issue_order($sformatf("promoted long wait of %0d cycles", hold), keys);
    promote_fixed = 1'b0;
    check_order   = 1'b1;
  endtask

  // A read waits HOLD cycles at the requester's port, offered but not
  // taken, behind an older read in that requester's entry. A younger read
  // of another requester arrives 100 cycles before the port opens. With
  // 3,100 cycles, stamps taken modulo 1,024 would put the younger first.
  task automatic offered_long_wait(input int hold);
    int keys[$];
    arrive_percent = 0;
    check_order    = 1'b0;
    block_reads("offered long wait");
    make_request(2, 1'b0);
    keys.push_back(tag_key(queue_q[2][0].req.tag));
    repeat (5) @(posedge clk);
    make_request(2, 1'b0);
    keys.push_back(tag_key(queue_q[2][1].req.tag));
    repeat (hold - 100) @(posedge clk);
    if (queue_q[2].size() != 2) fail("offered long wait: a held read left before the port took one");
    make_request(3, 1'b0);
    keys.push_back(tag_key(queue_q[3][0].req.tag));
    repeat (100) @(posedge clk);
    issue_keys.delete();
    ar_hold = 1'b0;
    drain();
    check_issue_order($sformatf("offered long wait of %0d cycles", hold), keys);
    check_order = 1'b1;
  endtask

  // Reads of one hot row until its refresh request is raised; hot_pool
  // entries base, base + 8, ... base + 40 share one row
  task automatic raise_row(input int base, input int queued);
    int waited;
    for (int n = 0; n < int'(rh_threshold); n++) begin
      if (int'(dut.u_addr_map.g_tracker.u_rowhammer.queue_count) > queued) break;
      forced_burst = hot_pool[base + 8 * (n % 6)];
      make_request(0, 1'b0);
      waited = 0;
      while ((queue_q[0].size() != 0 || outstanding.size() != 0) && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      repeat (4) @(posedge clk);
    end
    if (int'(dut.u_addr_map.g_tracker.u_rowhammer.queue_count) <= queued) begin
      fail("held row: no refresh request raised at the threshold");
    end
  endtask

  // Commands to a row whose refresh request waits for HOLD cycles behind a
  // refresh port that takes none move aside. The oldest of them goes to a
  // higher slot of the held commands than the younger ones, behind two
  // commands of another row that leave when that row's request is taken.
  // When the port takes the request they leave in their order, ahead of a
  // younger command to the same row (Interface specification, sections 3.4
  // and 7).
  task automatic held_row_long_wait(input int hold);
    int keys[$];
    arrive_percent = 0;
    check_order    = 1'b0;
    nrr_percent    = 0;
    force_burst    = 1'b1;
    repeat (4) @(posedge clk);
    raise_row(0, 0);
    raise_row(1, 1);
    // two commands to the first row take held slots 0 and 1
    for (int n = 0; n < 2; n++) begin
      forced_burst = hot_pool[8 * n];
      make_request(2 + n, 1'b0);
      repeat (20) @(posedge clk);
    end
    issue_keys.delete();
    // the oldest command to the second row takes slot 2
    forced_burst = hot_pool[1];
    make_request(0, 1'b0);
    keys.push_back(tag_key(queue_q[0][0].req.tag));
    repeat (20) @(posedge clk);
    if (dut.hold_valid_r != 4'b0111 || tag_key(dut.hold_req_r[2].tag) != keys[0]) begin
      fail("held row: the oldest command did not take held slot 2");
    end
    // the first row's request is taken, and its commands leave
    nrr_percent = 100;
    @(posedge clk);
    nrr_percent = 0;
    repeat (40) @(posedge clk);
    if (issue_keys.size() != 2) fail("held row: the first row's commands did not leave");
    // two younger commands to the second row take slots 0 and 1
    for (int n = 1; n < 3; n++) begin
      forced_burst = hot_pool[1 + 8 * n];
      make_request(n + 1, 1'b0);
      keys.push_back(tag_key(queue_q[n + 1][0].req.tag));
      repeat (20) @(posedge clk);
    end
    if (dut.hold_valid_r != 4'b0111 || tag_key(dut.hold_req_r[0].tag) != keys[1]) begin
      fail("held row: the younger commands did not take held slots 0 and 1");
    end
    repeat (hold) @(posedge clk);
    if (issue_place(keys[0]) >= 0) fail("held row: a held command left before its refresh");
    forced_burst = hot_pool[25];
    make_request(2, 1'b0);
    keys.push_back(tag_key(queue_q[2][0].req.tag));
    repeat (2) @(posedge clk);
    issue_keys.delete();
    nrr_percent = 100;
    drain();
    force_burst = 1'b0;
    check_issue_order($sformatf("rows held %0d cycles", hold), keys);
    check_order = 1'b1;
  endtask

  task automatic long_wait(input int hold);
    int   waited;
    int   first;
    int   held_key;
    arrive_percent = 0;
    check_order    = 1'b0;
    ar_hold        = 1'b1;
    repeat (2) @(posedge clk);
    // two reads fill the AR queue behind the port that does not take them
    make_request(2, 1'b0);
    make_request(2, 1'b0);
    waited = 0;
    while (queue_q[2].size() != 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (queue_q[2].size() != 0) fail("long wait: the AR queue did not take two reads");
    make_request(0, 1'b0);
    if (queue_q[0].size() != 1) fail("long wait: no burst free for the held read");
    held_key = tag_key(queue_q[0][0].req.tag);
    repeat (hold) @(posedge clk);
    if (queue_q[0].size() != 1) fail("long wait: the held read left before the port took one");
    make_request(2, 1'b0);
    make_request(3, 1'b0);
    make_request(1, 1'b0);
    repeat (2) @(posedge clk);
    ar_hold = 1'b0;
    first   = -1;
    waited  = 0;
    while (first < 0 && waited < 100) begin
      @(posedge clk);
      waited++;
      for (int r = 0; r < REQ; r++) begin
        if (head_take[r]) first = r;
      end
    end
    if (first != 0) begin
      fail($sformatf("long wait: after %0d cycles the held read lost to requester %0d", hold, first));
    end else if (tag_key(head_req[0].tag) != held_key) begin
      fail("long wait: requester 0 offered another request");
    end else begin
      long_waits++;
    end
    drain();
    check_order = 1'b1;
  endtask

  // 80 reads and one write, all at one latency, so that the write's B comes
  // while read data are offered in every cycle for about 60 more cycles. The
  // B must reach the response bus within B_WAIT + 3 cycles of stage 2 plus
  // the cycle in stage 1, not after the reads (Microarchitecture, section 8).
  localparam int B_RSP_MAX = 4 + 3 + 1;

  int       bb_take_cycle;
  int       bb_worst;
  int       bb_reads;
  bit       bb_on;

  always @(posedge clk) begin
    if (bb_on && rst_n) begin
      if (bvalid && bready) bb_take_cycle = cycle;
      if (rvalid && rready) bb_reads++;
      if (rsp_valid && rsp.write && bb_take_cycle >= 0) begin
        if (cycle - bb_take_cycle > bb_worst) bb_worst = cycle - bb_take_cycle;
        bb_take_cycle = -1;
      end
    end
  end

  task automatic b_behind_reads();
    int reads_during;
    lat_min        = 60;
    lat_max        = 60;
    arrive_percent = 0;
    down_busy      = 1'b0;
    check_order    = 1'b0;
    use_hot        = 1'b0;
    drain();
    bb_take_cycle = -1;
    bb_worst      = -1;
    bb_reads      = 0;
    bb_on         = 1'b1;
    for (int n = 0; n < 80; n++) make_request(0, 1'b0);
    repeat (20) @(posedge clk);
    make_request(1, 1'b1);
    drain();
    bb_on = 1'b0;
    $display("FIGURE write response among read data: %0d cycles from B to the response bus (at most %0d), %0d reads",
             bb_worst, B_RSP_MAX, bb_reads);
    if (bb_worst < 0) fail("no write response in the read-data phase");
    if (bb_worst > B_RSP_MAX) fail($sformatf("a write response waited %0d cycles behind read data", bb_worst));
    if (bb_reads < 80) fail("read data of the phase missing");
  endtask


  // Responses at the earliest cycle AXI4 allows: the DRAM model's latency 0
  // puts RVALID in the cycle right after the AR handshake and BVALID in the
  // cycle right after the later of the AW and W handshakes, which the port
  // monitor above measures. Reads and writes of every requester are mixed,
  // reads carry random ignore and hole masks, and each response's tag,
  // burst, status, data and error record are checked by check_response.
  // In the last rounds the responses of all but FREE of the 256 IDs are
  // withheld, so the few IDs left are freed and issued again back to back.
  localparam int EARLY_CYCLES = 4000;
  localparam int EARLY_HOLD_CYCLES = 2000;

  task automatic release_held();
    foreach (read_pend[i]) begin
      if (read_pend[i].due == HELD_DUE) read_pend[i].due = cycle;
    end
    foreach (write_pend[i]) begin
      if (write_pend[i].due == HELD_DUE) write_pend[i].due = cycle;
    end
    foreach (aw_q[i]) begin
      if (aw_q[i].due == HELD_DUE) aw_q[i].due = 0;
    end
  endtask

  task automatic earliest_responses();
    int free_ids[4] = '{1, 2, 4, 8};
    int saved_fault;
    int saved_issued;
    int saved_completed;
    int saved_reused;
    int saved_masked;
    bit saved_check;
    saved_fault     = fault_percent;
    saved_check     = check_order;
    saved_issued    = issued;
    saved_completed = completed;
    saved_reused    = id_reused;
    saved_masked    = masked_seen;
    drain();
    lat_min   = 0;
    lat_max   = 0;
    down_busy = 1'b0;
    mask_mix  = 1'b1;
    mon_reset();
    mon_on    = 1'b1;

    // every ID free, with the exact arbitration check: clean, then with faults
    check_order    = 1'b1;
    fault_percent  = 0;
    arrive_percent = 100;
    repeat (EARLY_CYCLES) @(posedge clk);
    drain();
    fault_percent  = 30;
    arrive_percent = 100;
    repeat (EARLY_CYCLES) @(posedge clk);
    drain();

    // all but a few IDs held by withheld responses; the arbiter then waits
    // for a free ID, which the order check does not model
    check_order = 1'b0;
    foreach (free_ids[n]) begin
      held_count     = 0;
      hold_left      = 256 - free_ids[n];
      arrive_percent = 100;
      repeat (EARLY_HOLD_CYCLES) @(posedge clk);
      if (held_count != 256 - free_ids[n]) begin
        fail($sformatf("earliest responses: %0d commands withheld, expected %0d", held_count,
                       256 - free_ids[n]));
      end
      hold_left = 0;
      release_held();
      drain();
    end
    mon_on = 1'b0;

    $display("FIGURE earliest responses: R %0d of %0d and B %0d of %0d in the cycle after their handshakes",
             early_r, mon_r_count, early_b, mon_b_count);
    $display("FIGURE earliest responses: %0d ID reuses, %0d of them within %0d cycles of the ID's last R or B (least %0d cycles), %0d earliest responses to such commands, at most %0d IDs open",
             mon_reuse, quick_reuse, QUICK_REUSE, reuse_gap_min, early_quick, id_out_peak);
    $display("earliest responses: %0d issued, %0d completed, %0d device faults under masks",
             issued - saved_issued, completed - saved_completed, masked_seen - saved_masked);
    if (early_r == 0) fail("no R came in the cycle after its AR handshake");
    if (early_b == 0) fail("no B came in the cycle after its AW and W handshakes");
    if (quick_reuse == 0 || early_quick == 0) fail("no ID reused at once with an earliest response");
    if (masked_seen == saved_masked) fail("no device fault under an ignore or hole mask");

    lat_min       = 10;
    lat_max       = 120;
    mask_mix      = 1'b0;
    fault_percent = saved_fault;
    check_order   = saved_check;
  endtask

  task automatic drain();
    int limit;
    arrive_percent = 0;
    limit = cycle + 5000;
    while ((outstanding.size() != 0 || queue_q[0].size() + queue_q[1].size() + queue_q[2].size()
            + queue_q[3].size() + queue_q[4].size() != 0) && cycle < limit) begin
      @(posedge clk);
    end
    if (outstanding.size() != 0) fail($sformatf("%0d requests never answered", outstanding.size()));
  endtask

  initial begin
    errors          = 0;
    issued          = 0;
    completed       = 0;
    bg_grants_model = 0;
    bg_slot_pulses  = 0;
    id_reused       = 0;
    corrected_seen  = 0;
    masked_seen     = 0;
    mask_mix        = 1'b0;
    hold_left       = 0;
    held_count      = 0;
    mon_on          = 1'b0;
    uncorr_seen     = 0;
    bus_seen        = 0;
    recomp_demand   = 0;
    pf_first        = 0;
    pf_mix          = 1'b0;
    stream_mode     = 1'b0;
    stream_lines    = 0;
    stream_fills    = 0;
    stream_scrubs   = 0;
    stream_grants   = 0;
    pf_backlog      = 0;
    pf_backlog_peak = 0;
    pf_no_entry     = 0;
    recomp_passed   = 0;
    promote_mix     = 1'b0;
    promote_grants  = 0;
    promote_passed  = 0;
    window_checked  = 0;
    fails_logged    = 0;
    fail_collisions = 0;
    recomp_mix      = 1'b0;
    fixed_device    = 1'b0;
    corr_limit      = 16'd0;
    share_model     = 0;
    wp_pass_model   = 0;
    bg_slot_check_m = 1'b0;
    reads_first     = 0;
    wp_bounded      = 0;
    ar_hold         = 1'b0;
    long_waits      = 0;
    long_orders     = 0;
    promote_fixed   = 1'b0;
    force_burst     = 1'b0;
    force_recomp    = 1'b0;
    last_issue_valid = 1'b0;
    r_key_presented = -1;
    rh_threshold    = 16'd4096;
    rh_trc          = 8'd26;
    use_hot         = 1'b0;
    nrr_percent     = 100;
    refreshes       = 0;
    row_peak        = 0;
    two_taken       = 0;
    resets          = 0;
    for (int i = 0; i < HOT; i++) begin
      // four rows of two banks, twelve columns each
      logic [DRAM_ADDR_W-1:0] addr;
      addr = '0;
      addr[MAP_ROW_LSB +: MAP_ROW_W]   = MAP_ROW_W'(100 + i % 4);
      addr[MAP_BANK_LSB +: MAP_BANK_W] = MAP_BANK_W'(3 + (i / 4) % 2);
      addr[MAP_COL_LSB +: MAP_COL_W]   = MAP_COL_W'(i / 8 + 2);
      addr[MAP_SUBCH_BIT]              = i[0];
      hot_pool[i] = addr[DRAM_ADDR_W-1:6];
    end
    for (int r = 0; r < REQ; r++) tag_next[r] = 0;
    for (int i = 0; i < POOL; i++) burst_pool[i] = {$urandom, $urandom};
    arrive_percent = 0;
    down_busy      = 1'b0;
    fault_percent  = 0;
    check_order    = 1'b1;
    lat_min        = 20;
    lat_max        = 90;
    promote_recomp     = 1'b0;
    promote_recomp_age = '0;
    promote_scrub      = 1'b0;
    promote_scrub_age  = '0;

    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // idle: one request at a time
    lat_min = 30;
    lat_max = 30;
    for (int n = 0; n < 40; n++) begin
      make_request(n % REQ, n[0]);
      repeat (80) @(posedge clk);
    end
    drain();

    // mixed traffic, out-of-order responses, exact arbitration check
    lat_min = 10;
    lat_max = 120;
    arrive_percent = 35;
    repeat (3000) @(posedge clk);
    reset_under_traffic();
    repeat (3000) @(posedge clk);
    drain();

    // waits past half the stamp range
    long_wait(600);
    long_wait(1000);
    // waits past the stamp range: 2,047 cycles would look like one cycle
    long_wait(2047);
    long_wait(3000);
    promoted_long_wait(3000, 1'b1);
    promoted_long_wait(3000, 1'b0);
    offered_long_wait(3100);

    // saturation: background share
    arrive_percent = 100;
    repeat (6000) @(posedge clk);
    drain();

    // saturation with recompaction commands in the demand class at the age
    // of the demand request that waits for them
    recomp_mix     = 1'b1;
    arrive_percent = 100;
    repeat (6000) @(posedge clk);
    drain();

    // recompaction commands and scrub rewrites in the background class,
    // promoted to demand at a waiting slot's age while the inputs say so
    promote_mix    = 1'b1;
    arrive_percent = 100;
    repeat (6000) @(posedge clk);
    drain();
    promote_mix    = 1'b0;

    // prefetch fills among scrub and recompaction in the background class
    pf_mix         = 1'b1;
    arrive_percent = 100;
    repeat (6000) @(posedge clk);
    drain();
    recomp_mix     = 1'b0;
    pf_mix         = 1'b0;

    // eight streams: every segment of eight line reads needs one prefetch
    // fill, about one slot in nine, while scrub reads back to back
    lat_min     = 60;
    lat_max     = 60;
    stream_mode = 1'b1;
    repeat (12000) @(posedge clk);
    stream_mode = 1'b0;
    drain();
    $display("FIGURE stream phase: %0d grants, line reads %0d, prefetch fills %0d (%0.2f%%, %0.2f%% needed), scrub %0d (%0.2f%%)",
             stream_grants, stream_lines, stream_fills, 100.0 * stream_fills / stream_grants,
             100.0 * stream_lines / 8 / stream_grants, stream_scrubs,
             100.0 * stream_scrubs / stream_grants);
    $display("FIGURE prefetch fills waiting: at most %0d, %0d not issued for want of an entry",
             pf_backlog_peak, pf_no_entry);
    if (pf_no_entry != 0 || pf_backlog_peak > 4) begin
      fail("prefetch fills fall behind the streams under scrub");
    end
    lat_min = 10;
    lat_max = 120;

    // downstream backpressure, with a reset in the middle
    check_order    = 1'b0;
    down_busy      = 1'b1;
    arrive_percent = 60;
    repeat (3000) @(posedge clk);
    reset_under_traffic();
    repeat (3000) @(posedge clk);
    drain();

    // faults on read data
    down_busy      = 1'b0;
    fault_percent  = 25;
    arrive_percent = 30;
    repeat (6000) @(posedge clk);
    drain();

    // responses at the earliest legal cycle, IDs reused at once
    earliest_responses();

    // device failures among back-to-back faulty reads: each failure record
    // comes beside the record of the next response and none is lost
    corr_limit     = 16'd4;
    fixed_device   = 1'b1;
    fault_percent  = 100;
    for (int round = 0; round < FAIL_ROUNDS; round++) begin
      arrive_percent = 100;
      repeat (1500) @(posedge clk);
      drain();
      repeat (20) @(posedge clk);
      if (fail_q.size() != 0) fail($sformatf("%0d failure records never logged", fail_q.size()));
      reset_under_traffic();
    end
    drain();
    fixed_device   = 1'b0;
    corr_limit     = 16'd0;
    $display("device failures logged %0d, in a cycle with a response record %0d",
             fails_logged, fail_collisions);
    if (fails_logged < 4 * FAIL_ROUNDS) fail("fewer device failures than rounds and rank sets");
    if (fail_collisions == 0) fail("no device failure met a response record");

    // hot rows under a low threshold, refresh port backpressured: held rows
    // move aside and the rest of the traffic passes
    fault_percent  = 0;
    check_order    = 1'b0;
    rh_threshold   = 16'd6;
    rh_trc         = 8'd255;
    use_hot        = 1'b1;
    nrr_percent    = 10;
    rst_n          <= 1'b0;
    repeat (5) @(posedge clk);
    share_model      = 0;
    wp_pass_model    = 0;
    bg_slot_check_m  = 1'b0;
    last_issue_valid = 1'b0;
    bg_window.delete();
    fail_q.delete();
    fail_due.delete();
    corr_count.delete();
    failed_model.delete();
    row_count.delete();
    row_peak         = 0;
    rst_n          <= 1'b1;
    arrive_percent = 60;
    repeat (8000) @(posedge clk);
    nrr_percent    = 100;
    repeat (4000) @(posedge clk);
    drain();
    $display("refreshes %0d, busiest row %0d activations, cycles with a request moved aside %0d",
             refreshes, row_peak, two_taken);
    if (refreshes == 0) fail("no refresh request in the hot-row phase");
    if (two_taken == 0) fail("no request was moved aside while another issued");

    // rows held behind the refresh port far past the stamp range
    held_row_long_wait(3000);

    // a write's B among read data in every cycle
    b_behind_reads();

    $display("issued %0d completed %0d, id reuse %0d, background slots %0d (model %0d)",
             issued, completed, id_reused, bg_slot_pulses, bg_grants_model);
    $display("corrected %0d uncorrectable %0d bus errors %0d", corrected_seen, uncorr_seen, bus_seen);
    if (id_reused == 0) fail("no downstream ID was reused");
    if (bg_slot_pulses != bg_grants_model) fail("background slot count differs from the model");
    if (corrected_seen == 0 || uncorr_seen == 0 || bus_seen == 0) fail("fault phase missed a kind");
    $display("recompaction demand grants %0d, of them ahead of younger demand %0d, windows of eight %0d",
             recomp_demand, recomp_passed, window_checked);
    if (recomp_demand == 0 || recomp_passed == 0) fail("recompaction never served as demand by age");
    $display("promoted grants %0d, of them ahead of younger demand %0d", promote_grants,
             promote_passed);
    if (promote_grants == 0 || promote_passed == 0) fail("no background command was promoted by age");
    if (window_checked == 0) fail("no window of eight grants under waiting demand");
    $display("reads granted ahead of a waiting write-path command %0d, write-path commands granted ahead of a waiting read %0d",
             reads_first, wp_bounded);
    if (reads_first == 0 || wp_bounded == 0) fail("read-first order or its write-path bound never seen");
    $display("reads held past 512 cycles and granted first %0d, long-wait orders kept %0d",
             long_waits, long_orders);
    if (long_waits != 4 || long_orders != 4) fail("long-wait checks incomplete");
    $display("prefetch fills taken ahead of older background requests %0d", pf_first);
    if (pf_first == 0) fail("prefetch fills never passed older background requests");
    if (resets != 2 + FAIL_ROUNDS) fail("reset phases missing");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  always @(posedge clk) begin
    cycle <= (rst_n === 1'b1) ? cycle + 1 : cycle;
    if (cycle > MAX_CYCLE) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  initial cycle = 0;

endmodule
