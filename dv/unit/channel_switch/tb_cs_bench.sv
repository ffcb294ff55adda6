// ============================================================================
// tb_cs_bench.sv : channel switch stimulus and scoreboard, one build
// ============================================================================

`timescale 1ns / 1ps

module tb_cs_bench
  import mcc_pkg::*;
#(
  parameter int    CHANNELS = 2,
  parameter string NAME     = "two channels"
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int REQ          = 5;
  localparam int CHOOSERS     = 2;
  localparam int RSP_LATENCY  = 5;
  // Queue depth and room rule as the Microarchitecture document states them
  localparam int QUEUE_DEPTH  = RSP_LATENCY + 2;
  localparam int ROOM_LIMIT   = QUEUE_DEPTH - RSP_LATENCY - 1;
  localparam int DRAIN_LIMIT  = 5000;

  typedef struct packed {
    ds_rsp_t              rsp;
    logic [DS_DATA_W-1:0] data;
  } item_t;

  typedef struct packed {
    item_t                item;
    int                   cycle;
  } queued_t;

  typedef struct packed {
    logic                 valid;
    ds_req_t              req;
    logic [DS_DATA_W-1:0] wdata;
    logic                 channel;
  } pending_t;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                                      rst_n;
  logic [REQ-1:0]                            req_valid;
  logic [REQ-1:0]                            req_ready;
  ds_req_t [REQ-1:0]                         req;
  logic [REQ-1:0][DS_DATA_W-1:0]             req_wdata;
  logic [REQ-1:0][0:0]                       req_channel;
  logic [REQ-1:0][CHANNELS-1:0]              ch_ready;
  logic [CHANNELS-1:0][REQ-1:0]              arb_req_valid;
  logic [CHANNELS-1:0][REQ-1:0]              arb_req_ready;
  ds_req_t [CHANNELS-1:0][REQ-1:0]           arb_req;
  logic [CHANNELS-1:0][REQ-1:0][DS_DATA_W-1:0] arb_req_wdata;
  logic [CHANNELS-1:0]                       src_valid;
  ds_rsp_t [CHANNELS-1:0]                    src_rsp;
  logic [CHANNELS-1:0][DS_DATA_W-1:0]        src_data;
  logic [CHANNELS-1:0]                       rsp_room;
  logic                                      rsp_valid;
  ds_rsp_t                                   rsp;
  logic [DS_DATA_W-1:0]                      rsp_data;
  logic [0:0]                                rsp_channel;

  mcc_channel_switch #(
    .CHANNELS    (CHANNELS),
    .REQUESTERS  (REQ),
    .RSP_LATENCY (RSP_LATENCY)
  ) u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_req_valid     (req_valid),
    .o_req_ready     (req_ready),
    .i_req           (req),
    .i_req_wdata     (req_wdata),
    .i_req_channel   (req_channel),
    .o_ch_ready      (ch_ready),
    .o_arb_req_valid (arb_req_valid),
    .i_arb_req_ready (arb_req_ready),
    .o_arb_req       (arb_req),
    .o_arb_req_wdata (arb_req_wdata),
    .i_arb_rsp_valid (src_valid),
    .i_arb_rsp       (src_rsp),
    .i_arb_rsp_data  (src_data),
    .o_rsp_room      (rsp_room),
    .o_rsp_valid     (rsp_valid),
    .o_rsp           (rsp),
    .o_rsp_data      (rsp_data),
    .o_rsp_channel   (rsp_channel)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  int cycle;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("[%s] ERROR cycle %0d: %s", NAME, cycle, text);
  endtask

  function automatic logic [DS_DATA_W-1:0] random_data();
    logic [DS_DATA_W-1:0] value;
    for (int i = 0; i < DS_DATA_W / 32; i++) value[32*i +: 32] = $urandom;
    return value;
  endfunction

  function automatic ds_rsp_t random_rsp();
    logic [95:0] value;
    value = {$urandom, $urandom, $urandom};
    return value[$bits(ds_rsp_t)-1:0];
  endfunction

  function automatic int pick_channel();
    return (CHANNELS == 1) ? 0 : int'($urandom_range(1));
  endfunction

  // ==========================================================================
  // Arbiter models: response sources
  // ==========================================================================

  // Each source holds at most RSP_LATENCY responses, takes new ones (an R
  // and a B, up to two a cycle) only in a cycle with room, and sends the
  // oldest, so it stops within RSP_LATENCY responses after room falls
  item_t  pipe [CHANNELS][$];
  int     made [CHANNELS];
  int     emit_percent [CHANNELS];
  int     take_percent [CHANNELS];
  bit     fill [CHANNELS];
  bit     burst [CHANNELS];
  bit     bursting [CHANNELS];
  bit     single_shot;

  function automatic item_t new_item(input int c);
    item_t value;
    value.rsp           = '0;
    value.rsp.tag.kind  = tag_kind_e'($urandom_range(6));
    value.rsp.tag.index = TAG_IDX_W'(made[c]);
    value.rsp.write     = $urandom_range(1);
    value.rsp.bus_error = ($urandom_range(15) == 0);
    value.rsp.burst     = {1'(c), (BURST_ADDR_W - 1)'(made[c])};
    value.rsp.uncorr    = ($urandom_range(7) == 0) ? GRANULES'($urandom) : '0;
    value.rsp.poisoned  = ($urandom_range(7) == 0) ? GRANULES'($urandom) : '0;
    value.rsp.corrected = $urandom_range(1);
    value.rsp.device    = DEV_IDX_W'($urandom);
    value.data          = random_data();
    made[c]++;
    return value;
  endfunction

  // ==========================================================================
  // Requesters and arbiter request ports
  // ==========================================================================

  // Requesters below CHOOSERS hold one request per channel and offer one
  // whose channel is ready; the others hold one request until it is taken
  pending_t [REQ-1:0][1:0] cand;
  logic [REQ-1:0]          prefer;
  int                      next_id;
  int                      want_channel [int];
  int                      got_channel [int];
  int                      got_count [int];
  int                      sent_count;
  int                      taken_count [CHANNELS];
  int                      req_percent;
  bit                      stall_ch0;
  bit                      stall_r;
  int                      stall_ch1_taken;
  int                      stall_ch0_taken;
  logic [REQ-1:0]          offer_channel;
  logic [REQ-1:0]          offer_slot;

  always_comb begin
    int c;
    for (int r = 0; r < REQ; r++) begin
      offer_channel[r] = 1'b0;
      offer_slot[r]    = 1'b0;
      req_valid[r]     = 1'b0;
      if (r < CHOOSERS) begin
        for (int k = 0; k < CHANNELS; k++) begin
          c = (CHANNELS == 1) ? 0 : (k ^ int'(prefer[r]));
          if (!req_valid[r] && cand[r][c].valid && ch_ready[r][c]) begin
            req_valid[r]     = 1'b1;
            offer_channel[r] = 1'(c);
            offer_slot[r]    = 1'(c);
          end
        end
      end else begin
        req_valid[r]     = cand[r][0].valid;
        offer_channel[r] = cand[r][0].channel;
      end
      req[r]         = cand[r][offer_slot[r]].req;
      req_wdata[r]   = cand[r][offer_slot[r]].wdata;
      req_channel[r] = offer_channel[r];
    end
  end

  function automatic pending_t new_request(input int r, input int c);
    pending_t value;
    value.valid       = 1'b1;
    value.channel     = 1'(c);
    value.req         = '0;
    value.req.write   = $urandom_range(1);
    value.req.burst   = BURST_ADDR_W'(next_id);
    value.req.tag     = '{kind: TAG_LINE, index: TAG_IDX_W'(r)};
    value.req.age     = AGE_W'($urandom);
    value.req.ignore  = GRANULES'($urandom);
    value.req.poison  = GRANULES'($urandom);
    value.wdata       = random_data();
    want_channel[next_id] = c;
    next_id++;
    return value;
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  queued_t model_q [CHANNELS][$];
  bit      lost_r [CHANNELS];
  bit      room_expect [CHANNELS];
  int      passes [CHANNELS];
  int      queued_rsp [CHANNELS];
  int      out_count [CHANNELS];
  int      dropped [CHANNELS];
  int      max_occupancy [CHANNELS];
  int      room_low_cycles [CHANNELS];
  int      room_falls [CHANNELS];
  int      both_cycles;
  int      max_added;
  int      isolated;
  int      isolated_late;
  int      busy_cycles;
  int      busy_out;
  bit      measure_busy;

  // ==========================================================================
  // Cycle check
  // ==========================================================================

  // Runs at each rising edge on the values of the cycle that ends there,
  // then sets the stimulus of the next cycle
  task automatic check_requests();
    logic expect_valid;
    int   id;
    for (int r = 0; r < REQ; r++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        expect_valid = req_valid[r] && (int'(req_channel[r]) == c);
        if (arb_req_valid[c][r] !== expect_valid) begin
          fail($sformatf("requester %0d valid at channel %0d is %b, expected %b", r, c,
                         arb_req_valid[c][r], expect_valid));
        end
        if (expect_valid && (arb_req[c][r] !== req[r] || arb_req_wdata[c][r] !== req_wdata[r])) begin
          fail($sformatf("requester %0d request altered on its way to channel %0d", r, c));
        end
        if (ch_ready[r][c] !== arb_req_ready[c][r]) begin
          fail($sformatf("requester %0d sees channel %0d ready %b, arbiter shows %b", r, c,
                         ch_ready[r][c], arb_req_ready[c][r]));
        end
        if (arb_req_valid[c][r] && arb_req_ready[c][r]) begin
          id = int'(arb_req[c][r].burst);
          got_count[id]   = got_count.exists(id) ? got_count[id] + 1 : 1;
          got_channel[id] = c;
          taken_count[c]++;
          if (stall_r) begin
            if (c == 0) stall_ch0_taken++;
            else        stall_ch1_taken++;
          end
        end
      end
      if (req_valid[r] && req_ready[r] !== arb_req_ready[req_channel[r]][r]) begin
        fail($sformatf("requester %0d ready %b differs from its channel's", r, req_ready[r]));
      end
    end
  endtask

  task automatic check_responses();
    item_t head [CHANNELS];
    bit    head_valid [CHANNELS];
    bit    from_source [CHANNELS];
    int    head_cycle [CHANNELS];
    bit    any;
    int    ch;
    bit    taken;

    any = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      head_valid[c]  = 1'b0;
      from_source[c] = 1'b0;
      head[c]        = '0;
      head_cycle[c]  = cycle;
      if (model_q[c].size() != 0) begin
        head_valid[c] = 1'b1;
        head[c]       = model_q[c][0].item;
        head_cycle[c] = model_q[c][0].cycle;
      end else if (src_valid[c]) begin
        head_valid[c]  = 1'b1;
        from_source[c] = 1'b1;
        head[c]        = '{rsp: src_rsp[c], data: src_data[c]};
      end
      any |= head_valid[c];
      if (rsp_room[c] !== room_expect[c]) begin
        fail($sformatf("channel %0d room %b, expected %b with %0d queued", c, rsp_room[c],
                       room_expect[c], model_q[c].size()));
      end
      if (!rsp_room[c]) room_low_cycles[c]++;
    end
    if (CHANNELS == 2 && head_valid[0] && head_valid[1]) both_cycles++;
    if (measure_busy) begin
      busy_cycles++;
      if (rsp_valid) busy_out++;
    end

    // One response whenever a head waits, and it is that channel's head
    ch = -1;
    if (rsp_valid !== any) begin
      fail($sformatf("response valid %b with heads waiting %b", rsp_valid, any));
    end else if (rsp_valid) begin
      ch = int'(rsp_channel);
      if (ch >= CHANNELS) begin
        fail($sformatf("response names channel %0d", ch));
        ch = -1;
      end else if (!head_valid[ch]) begin
        fail($sformatf("response of channel %0d, which has none waiting", ch));
        ch = -1;
      end else if (rsp !== head[ch].rsp || rsp_data !== head[ch].data) begin
        fail($sformatf("channel %0d response out of order or altered (tag index %0d, expected %0d)",
                       ch, rsp.tag.index, head[ch].rsp.tag.index));
      end
    end
    if (ch >= 0) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (c != ch && lost_r[c]) begin
          fail($sformatf("channel %0d head waited a second cycle", c));
        end
      end
      if (cycle - head_cycle[ch] > max_added) max_added = cycle - head_cycle[ch];
      if (single_shot) begin
        isolated++;
        if (!from_source[ch]) isolated_late++;
      end
      out_count[ch]++;
    end

    // Queue model
    for (int c = 0; c < CHANNELS; c++) begin
      taken = (ch == c);
      lost_r[c] = head_valid[c] && !taken;
      if (taken && !from_source[c]) void'(model_q[c].pop_front());
      if (src_valid[c]) begin
        if (taken && from_source[c]) begin
          passes[c]++;
        end else begin
          model_q[c].push_back('{item: '{rsp: src_rsp[c], data: src_data[c]}, cycle: cycle});
          queued_rsp[c]++;
        end
      end
      if (model_q[c].size() > QUEUE_DEPTH) begin
        fail($sformatf("channel %0d holds %0d responses, above the queue depth", c,
                       model_q[c].size()));
      end
      if (model_q[c].size() > max_occupancy[c]) max_occupancy[c] = model_q[c].size();
      room_expect[c] = (CHANNELS == 1) || (model_q[c].size() <= ROOM_LIMIT);
      if (rsp_room[c] && !room_expect[c]) room_falls[c]++;
    end
  endtask

  task automatic advance_sources();
    bit send;
    int takes;
    bit idle;
    int pick;
    for (int c = 0; c < CHANNELS; c++) begin
      if (src_valid[c]) void'(pipe[c].pop_front());
      if (rsp_room[c] && !single_shot) begin
        if (fill[c]) begin
          takes = 2;
        end else if ($urandom_range(99) < take_percent[c]) begin
          takes = $urandom_range(1, 2);
        end else begin
          takes = 0;
        end
        for (int k = 0; k < takes; k++) begin
          if (pipe[c].size() < RSP_LATENCY) pipe[c].push_back(new_item(c));
        end
      end
      // A bursting source gathers RSP_LATENCY responses and then sends
      // them back to back, so a full load arrives just as room falls
      if (burst[c]) begin
        if (pipe[c].size() == RSP_LATENCY && $urandom_range(3) == 0) bursting[c] = 1'b1;
        if (pipe[c].size() == 0) bursting[c] = 1'b0;
        send = bursting[c] && (pipe[c].size() != 0);
      end else begin
        send = (pipe[c].size() != 0) && ($urandom_range(99) < emit_percent[c]);
      end
      src_valid[c] <= send;
      src_rsp[c]   <= send ? pipe[c][0].rsp : random_rsp();
      src_data[c]  <= send ? pipe[c][0].data : random_data();
    end

    // One response at a time on an idle switch
    if (single_shot && ($urandom_range(99) < 5)) begin
      idle = 1'b1;
      for (int c = 0; c < CHANNELS; c++) begin
        idle &= (pipe[c].size() == 0) && (model_q[c].size() == 0) && !src_valid[c];
      end
      if (idle) begin
        pick = pick_channel();
        pipe[pick].push_back(new_item(pick));
      end
    end
  endtask

  task automatic advance_requests();
    bit used;
    bit gone;
    for (int r = 0; r < REQ; r++) begin
      if (req_valid[r] && req_ready[r]) begin
        cand[r][offer_slot[r]].valid <= 1'b0;
        sent_count++;
      end
      for (int c = 0; c < 2; c++) begin
        used = (r < CHOOSERS) ? (c < CHANNELS) : (c == 0);
        gone = req_valid[r] && req_ready[r] && int'(offer_slot[r]) == c;
        if (used && (!cand[r][c].valid || gone) && ($urandom_range(99) < req_percent)) begin
          cand[r][c] <= new_request(r, (r < CHOOSERS) ? c : pick_channel());
        end
      end
      prefer[r] <= $urandom_range(1);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      for (int r = 0; r < REQ; r++) begin
        arb_req_ready[c][r] <= !(stall_ch0 && c == 0) && ($urandom_range(99) < 60);
      end
    end
    stall_r <= stall_ch0;
  endtask

  task automatic clear_all();
    for (int c = 0; c < CHANNELS; c++) begin
      dropped[c] += pipe[c].size() + model_q[c].size();
      pipe[c].delete();
      model_q[c].delete();
      lost_r[c]      = 1'b0;
      bursting[c]    = 1'b0;
      room_expect[c] = (CHANNELS == 1);
      src_valid[c]  <= 1'b0;
    end
    for (int r = 0; r < REQ; r++) begin
      cand[r][0].valid <= 1'b0;
      cand[r][1].valid <= 1'b0;
    end
    arb_req_ready <= '0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear_all();
    end else begin
      check_requests();
      check_responses();
      advance_sources();
      advance_requests();
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic set_sources(input int emit0, input int take0, input bit fill0,
                             input int emit1, input int take1, input bit fill1);
    for (int c = 0; c < CHANNELS; c++) burst[c] = 1'b0;
    emit_percent[0] = emit0;
    take_percent[0] = take0;
    fill[0]         = fill0;
    if (CHANNELS == 2) begin
      emit_percent[1] = emit1;
      take_percent[1] = take1;
      fill[1]         = fill1;
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int limit;
    bit busy;
    set_sources(100, 0, 1'b0, 100, 0, 1'b0);
    req_percent = 0;
    limit       = cycle + DRAIN_LIMIT;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int c = 0; c < CHANNELS; c++) begin
        busy |= (pipe[c].size() != 0) || (model_q[c].size() != 0) || src_valid[c];
      end
      for (int r = 0; r < REQ; r++) busy |= cand[r][0].valid || cand[r][1].valid;
    end while (busy && cycle < limit);
    if (busy) fail("traffic did not drain");
  endtask

  task automatic pulse_reset(input int count);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (count) @(negedge clk);
    rst_n = 1'b1;
  endtask

  int phase_start;
  int phase_out;

  initial begin
    done          = 1'b0;
    errors        = 0;
    cycle         = 0;
    next_id       = 0;
    sent_count    = 0;
    both_cycles   = 0;
    max_added     = 0;
    isolated      = 0;
    isolated_late = 0;
    busy_cycles   = 0;
    busy_out      = 0;
    measure_busy  = 1'b0;
    single_shot   = 1'b0;
    stall_ch0     = 1'b0;
    stall_r       = 1'b0;
    stall_ch0_taken = 0;
    stall_ch1_taken = 0;
    req_percent   = 0;
    prefer        = '0;
    cand          = '0;
    arb_req_ready = '0;
    src_valid     = '0;
    src_rsp       = '0;
    src_data      = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      made[c]            = 0;
      passes[c]          = 0;
      queued_rsp[c]      = 0;
      out_count[c]       = 0;
      dropped[c]         = 0;
      max_occupancy[c]   = 0;
      room_low_cycles[c] = 0;
      room_falls[c]      = 0;
      taken_count[c]     = 0;
      lost_r[c]          = 1'b0;
      burst[c]           = 1'b0;
      bursting[c]        = 1'b0;
      room_expect[c]     = (CHANNELS == 1);
    end
    set_sources(0, 0, 1'b0, 0, 0, 1'b0);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Idle switch, one response at a time: every one must pass in its cycle
    single_shot = 1'b1;
    req_percent = 30;
    set_sources(100, 0, 1'b0, 100, 0, 1'b0);
    wait_cycles(3000);
    single_shot = 1'b0;
    drain();
    if (isolated < 50) fail($sformatf("only %0d isolated responses", isolated));
    if (isolated_late != 0) fail($sformatf("%0d isolated responses were delayed", isolated_late));
    $display("[%s] idle: %0d single responses, %0d delayed",
             NAME, isolated, isolated_late);

    // Both channels full, a response from each in almost every cycle
    req_percent = 80;
    set_sources(100, 100, 1'b1, 100, 100, 1'b1);
    wait_cycles(30);
    measure_busy = 1'b1;
    phase_start  = both_cycles;
    wait_cycles(4000);
    measure_busy = 1'b0;
    $display("[%s] saturated: %0d of %0d cycles carried a response, %0d with both heads waiting",
             NAME, busy_out, busy_cycles, both_cycles - phase_start);
    if (busy_out != busy_cycles) fail("the response bus idled while both channels were saturated");

    // Random gaps on both channels
    set_sources(60, 50, 1'b0, 55, 60, 1'b0);
    wait_cycles(4000);
    set_sources(90, 80, 1'b0, 30, 20, 1'b0);
    wait_cycles(3000);

    // Sources that gather a full load and send it back to back
    set_sources(0, 100, 1'b0, 0, 60, 1'b0);
    for (int c = 0; c < CHANNELS; c++) burst[c] = 1'b1;
    wait_cycles(3000);

    // One channel saturated, the other sparse
    set_sources(100, 100, 1'b1, 20, 15, 1'b0);
    wait_cycles(2000);
    set_sources(25, 10, 1'b0, 100, 100, 1'b1);
    wait_cycles(2000);

    // Reset in the middle of saturated traffic, then traffic at once
    set_sources(100, 100, 1'b1, 100, 100, 1'b1);
    wait_cycles(500);
    pulse_reset(3);
    wait_cycles(1500);

    // Channel 0 stops taking requests; the choosing requesters go on with
    // channel 1 while its responses keep flowing
    set_sources(70, 60, 1'b0, 70, 60, 1'b0);
    stall_ch0 = 1'b1;
    wait_cycles(1500);
    stall_ch0 = 1'b0;
    if (CHANNELS == 2 && stall_ch1_taken < 500) begin
      fail($sformatf("only %0d channel-1 requests taken while channel 0 stalled", stall_ch1_taken));
    end
    if (stall_ch0_taken != 0) fail("channel 0 took requests while stalled");

    drain();

    // Totals
    foreach (want_channel[id]) begin
      if (got_count.exists(id)) begin
        if (got_count[id] != 1) fail($sformatf("request %0d reached an arbiter %0d times", id, got_count[id]));
        if (got_channel[id] != want_channel[id]) begin
          fail($sformatf("request %0d reached channel %0d, not %0d", id, got_channel[id],
                         want_channel[id]));
        end
      end
    end
    foreach (got_count[id]) begin
      if (!want_channel.exists(id)) fail($sformatf("unknown request %0d at an arbiter", id));
    end
    for (int c = 0; c < CHANNELS; c++) begin
      $display("[%s] channel %0d: %0d responses made, %0d out, %0d lost in reset, %0d passed in their cycle, %0d queued, max queued %0d, room low %0d cycles (%0d falls), %0d requests",
               NAME, c, made[c], out_count[c], dropped[c], passes[c], queued_rsp[c], max_occupancy[c],
               room_low_cycles[c], room_falls[c], taken_count[c]);
      if (made[c] != out_count[c] + dropped[c]) begin
        fail($sformatf("channel %0d: %0d responses made, %0d out and %0d lost in reset", c, made[c],
                       out_count[c], dropped[c]));
      end
      if (passes[c] == 0) fail($sformatf("channel %0d never passed a response in its cycle", c));
      if (taken_count[c] == 0) fail($sformatf("channel %0d took no request", c));
      if (CHANNELS == 2) begin
        if (max_occupancy[c] <= ROOM_LIMIT + 1) fail($sformatf("channel %0d queue never filled", c));
        if (room_falls[c] < 10) fail($sformatf("channel %0d room fell only %0d times", c, room_falls[c]));
      end
    end
    $display("[%s] %0d requests sent, largest added latency %0d cycles, %0d cycles with both heads",
             NAME, sent_count, max_added, both_cycles);
    if (CHANNELS == 2 && max_added > QUEUE_DEPTH * 2) fail("a response waited longer than the queue allows");
    done = 1'b1;
  end

endmodule
