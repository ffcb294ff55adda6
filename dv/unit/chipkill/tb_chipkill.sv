// ============================================================================
// tb_chipkill.sv : chipkill encoder and decoder unit testbench
// ============================================================================

module tb_chipkill;

  import mcc_pkg::*;

  localparam int META_W = 16;
  localparam int MAX_VECTORS = 4096;
  localparam int TWO_PER_CLASS = 100000;
  localparam int CLASSES = 4;
  localparam int MAX_TWO = 3 * TWO_PER_CLASS;
  localparam int POOL = 16;
  localparam int WATCHDOG = 400000;

  // ==========================================================================
  // Vector records (layout in the file headers)
  // ==========================================================================

  typedef struct packed {
    logic [7:0]           group;
    logic [3:0]           erase;
    logic [3:0]           failed;
    logic [3:0]           subch;
    logic [3:0]           rank;
    logic [7:0]           ignore;
    logic [7:0]           hole;
    logic [DS_DATA_W-1:0] data;
    logic [DS_USER_W-1:0] user;
    logic [DS_DATA_W-1:0] exp_data;
    logic [7:0]           exp_uncorr;
    logic [7:0]           exp_poisoned;
    logic [3:0]           exp_corrected;
    logic [3:0]           exp_device;
    logic [15:0]          exp_syndrome;
    logic [3:0]           exp_long;
  } vector_t;

  typedef struct packed {
    logic [7:0]  pool;
    logic [3:0]  burst_class;
    logic [7:0]  hole;
    logic [7:0]  poisoned;
    logic [7:0]  ignore;
    logic [3:0]  device_a;
    logic [3:0]  device_b;
    logic [3:0]  kind_a;
    logic [3:0]  kind_b;
    logic [63:0] errors_a;
    logic [63:0] errors_b;
    logic [7:0]  exp_uncorr;
    logic [7:0]  exp_poisoned;
    logic [3:0]  exp_corrected;
    logic [3:0]  exp_device;
    logic [3:0]  exp_miscorrected;
  } two_t;

  typedef struct packed {
    logic [DS_DATA_W-1:0] data;
    logic [7:0]           poison;
    logic [DS_USER_W-1:0] user;
  } encode_t;

  localparam int GROUP_ERASE = 9;
  localparam int GROUP_SWITCH = 10;
  localparam int GROUP_ERASE_HOLE = 15;
  localparam int GROUP_STALE = 16;
  localparam int GROUP_ONE_LIVE = 17;
  localparam int GROUP_TWO_FITS = 18;
  // Interface specification values, kept apart from the package
  localparam logic [7:0] POISON_CONSTANT = 8'h5A;
  localparam logic [7:0] POISON_SYNDROME = 8'hEE;
  localparam logic [7:0] FIELD_LOW = 8'h1D;
  // Locator of position k in element k
  localparam logic [9:0][7:0] LOCATORS = {
    8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80, 8'h1D, 8'h3A
  };
  // Filed layout (b): lines in codewords 0 to 2, 5 and 6, stale holes 3 and 4
  localparam logic [7:0] FILED_HOLE = 8'h98;
  localparam logic [7:0] FILED_STALE = 8'h18;
  // Filed layout (a): a line in codeword 0, holes 1 to 7
  localparam logic [7:0] FILED_A_HOLE = 8'hFE;

  logic [$bits(vector_t)-1:0]       vector_mem    [MAX_VECTORS];
  logic [   $bits(two_t)-1:0]       two_mem       [    MAX_TWO];
  logic [$bits(encode_t)-1:0]       encode_mem    [MAX_VECTORS];

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic                             clk;
  logic                             rst_n;
  logic [               15:0]       corr_limit;
  logic                             in_valid;
  logic                             in_ready;
  logic [      DS_DATA_W-1:0]       in_data;
  logic [      DS_USER_W-1:0]       in_user;
  logic                             in_subch;
  logic                             in_rank;
  logic [      CODEWORDS-1:0]       in_ignore;
  logic [      CODEWORDS-1:0]       in_hole;
  logic                             s1_subch;
  logic                             s1_rank;
  logic [      CODEWORDS-1:0]       s1_ignore;
  logic [      CODEWORDS-1:0]       s1_hole;

  // The decoder takes these with the burst in stage 1
  always @(posedge clk) begin
    s1_subch  <= in_subch;
    s1_rank   <= in_rank;
    s1_ignore <= in_ignore;
    s1_hole   <= in_hole;
  end
  logic [         META_W-1:0]       in_meta;
  logic                             out_valid;
  logic [      DS_DATA_W-1:0]       out_data;
  logic [      CODEWORDS-1:0]       out_uncorr;
  logic                             out_uncorr_checked;
  logic [      CODEWORDS-1:0]       out_poisoned;
  logic                             out_corrected;
  logic [      DEV_IDX_W-1:0]       out_device;
  logic [               15:0]       out_syndrome;
  logic [         META_W-1:0]       out_meta;
  logic [    ALL_DEVICES-1:0][15:0] dev_count;
  logic [    ALL_DEVICES-1:0]       failed;
  logic                             ev_dev_failed;

  logic [      DS_DATA_W-1:0]       enc_data;
  logic [      CODEWORDS-1:0]       enc_poison;
  logic [      DS_USER_W-1:0]       enc_user;

  mcc_chipkill #(
      .META_W(META_W)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_corr_limit   (corr_limit),
      .i_valid        (in_valid),
      .o_in_ready     (in_ready),
      .i_data         (in_data),
      .i_user         (in_user),
      .i_s1_subch     (s1_subch),
      .i_s1_rank      (s1_rank),
      .i_s1_ignore    (s1_ignore),
      .i_s1_hole      (s1_hole),
      .i_meta         (in_meta),
      .o_valid        (out_valid),
      .o_data         (out_data),
      .o_uncorr       (out_uncorr),
      .o_uncorr_checked(out_uncorr_checked),
      .o_poisoned     (out_poisoned),
      .o_corrected    (out_corrected),
      .o_device       (out_device),
      .o_syndrome     (out_syndrome),
      .o_meta         (out_meta),
      .o_dev_count    (dev_count),
      .o_failed       (failed),
      .o_ev_dev_failed(ev_dev_failed)
  );

  mcc_ck_encode encoder (
      .i_data  (enc_data),
      .i_poison(enc_poison),
      .o_user  (enc_user)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  typedef struct {
    logic [DS_DATA_W-1:0] data;
    logic [7:0]           uncorr;
    logic                 uncorr_checked;
    logic [7:0]           poisoned;
    logic                 corrected;
    logic [3:0]           device;
    logic [15:0]          syndrome;
    logic                 check_data;
    logic                 check_syndrome;
    logic [7:0]           used;
    int                   burst_class;
    int                   group;
    logic [7:0]           hole;
    logic [7:0]           ignore;
    logic [7:0]           erred;
    logic [7:0]           left;
    bit                   normal;
    logic [7:0]           own_uncorr;
    logic [7:0]           own_poisoned;
    logic                 own_corrected;
    logic [3:0]           own_device;
    bit                   tally;
    longint               out_edge;
    logic [DS_DATA_W-1:0] original;
    int                   two_index;
    int                   vector_index;
    logic                 model_miscorrected;
  } expect_t;

  longint         edge_count;
  int             errors;
  int             outputs;
  expect_t        pending          [int];
  bit             long_exit        [longint];
  int             latency_clean;
  int             latency_long;
  int             latency_delayed;
  int             model_count      [ALL_DEVICES];
  int             ev_seen;
  logic    [15:0] meta_next;

  // Two-device tallies per burst class
  int             two_sent         [CLASSES];
  int             two_uncorr       [CLASSES];
  int             two_intact       [CLASSES];
  int             two_miscorrected [CLASSES];

  // Stale-hole tallies of group 16, group 17 case (a) and group 17 case (b):
  // bursts, corrected ones, UNCORRECTABLE records, bursts with a live granule
  // reported uncorrectable, and the devices of the filed layouts
  int             stale_sent       [3];
  int             stale_corrected  [3];
  int             stale_records    [3];
  int             stale_live_bad   [3];
  int             stale_only;
  int             stale_only_clean;
  int             stale_limit;
  int             filed_sent       [2];
  logic [DEVICES-1:0] filed_devices [2];
  int             filed_a_sent;
  logic [DEVICES-1:0] filed_a_devices;
  int             filed_b_sent;
  int             filed_b_quiet;
  bit             tally_on;

  // Vectors of the random-order pass and two-device faults with an error
  int             vector_failed    [int];
  int             pass_vectors;
  int             two_failed       [CLASSES];

  // Bursts in normal mode with no error in a live codeword outside the
  // ignore mask, and those of them not corrected
  int             hole_only_sent;
  int             hole_only_quiet;

  // Next accepted burst
  expect_t        staged;
  bit             staged_long;

  function automatic int dev_index(input logic subch, input logic rank, input logic [3:0] dev);
    return int'(subch) * 20 + int'(rank) * 10 + int'(dev);
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (long_exit.exists(edge_count - 1)) begin
      long_exit.delete(edge_count - 1);
    end
    if (!rst_n) begin
      pending.delete();
      long_exit.delete();
    end else begin
      if (in_valid) begin
        expect_t item;
        item = staged;
        if (!in_ready) begin
          fail("o_in_ready low");
        end
        if (staged_long || long_exit.exists(edge_count + 1)) begin
          item.out_edge = edge_count + 3;
          long_exit[edge_count+3] = 1'b1;
          if (!staged_long) begin
            latency_delayed++;
          end else begin
            latency_long++;
          end
        end else begin
          item.out_edge = edge_count + 1;
          latency_clean++;
        end
        if (pending.exists(int'(in_meta))) begin
          fail($sformatf("meta %0d reused in flight", in_meta));
        end
        pending[int'(in_meta)] = item;
        if (item.corrected) begin
          model_count_add(dev_index(in_subch, in_rank, item.device));
        end
      end
      if (ev_dev_failed) begin
        ev_seen++;
      end
      if (out_valid) begin
        check_output();
      end
    end
  end

  function automatic void model_count_add(input int index);
    if (model_count[index] < 65535) begin
      model_count[index]++;
    end
  endfunction

  function automatic void check_output();
    expect_t item;
    int      errors_before;
    errors_before = errors;
    outputs++;
    if (!pending.exists(int'(out_meta))) begin
      fail($sformatf("output with unknown meta %0d", out_meta));
      return;
    end
    item = pending[int'(out_meta)];
    pending.delete(int'(out_meta));
    if (item.out_edge != edge_count) begin
      fail($sformatf(
           "meta %0d left at edge %0d, expected edge %0d", out_meta, edge_count, item.out_edge));
    end
    if (out_uncorr !== item.uncorr || out_poisoned !== item.poisoned
        || out_corrected !== item.corrected || out_device !== item.device) begin
      fail($sformatf(
           "meta %0d group %0d: uncorr %h poisoned %h corrected %b device %0d, expected %h %h %b %0d",
           out_meta,
           item.group,
           out_uncorr,
           out_poisoned,
           out_corrected,
           out_device,
           item.uncorr,
           item.poisoned,
           item.corrected,
           item.device
           ));
    end
    if (out_uncorr_checked !== item.uncorr_checked) begin
      fail($sformatf("meta %0d group %0d: uncorrectable inside the check %b, expected %b",
                     out_meta, item.group, out_uncorr_checked, item.uncorr_checked));
    end
    if (item.normal) begin
      own_check(item);
    end
    if ((item.group == GROUP_STALE || item.group == GROUP_ONE_LIVE) && item.tally) begin
      stale_tally(item);
    end
    if (item.check_syndrome && out_syndrome !== item.syndrome) begin
      fail($sformatf("meta %0d: syndrome %h expected %h", out_meta, out_syndrome, item.syndrome));
    end
    if (item.check_data) begin
      for (int j = 0; j < CODEWORDS; j++) begin
        if (out_data[64*j+:64] !== item.data[64*j+:64]) begin
          fail($sformatf("meta %0d group %0d: data mismatch in granule %0d", out_meta, item.group,
                         j));
        end
      end
    end
    if (item.two_index >= 0) begin
      two_tally(item);
    end
    if (errors != errors_before) begin
      if (item.two_index >= 0) begin
        two_failed[item.burst_class]++;
      end else if (item.vector_index >= 0) begin
        vector_failed[item.vector_index] = item.group;
      end
    end
  endfunction

  // Outcome of the testbench's own derivation of the device check, and a
  // burst with no live error is never corrected
  function automatic void own_check(input expect_t item);
    if (out_uncorr !== item.own_uncorr || out_poisoned !== item.own_poisoned
        || out_corrected !== item.own_corrected
        || (item.own_corrected && out_device !== item.own_device)) begin
      fail($sformatf(
           "meta %0d group %0d: uncorr %h poisoned %h corrected %b device %0d, own rule %h %h %b %0d",
           out_meta,
           item.group,
           out_uncorr,
           out_poisoned,
           out_corrected,
           out_device,
           item.own_uncorr,
           item.own_poisoned,
           item.own_corrected,
           item.own_device
           ));
    end
    if ((item.erred & ~item.hole & ~item.ignore) == '0) begin
      hole_only_sent++;
      if (out_corrected) begin
        fail($sformatf("meta %0d group %0d: errors in holes only, corrected on device %0d",
                       out_meta, item.group, out_device));
      end else begin
        hole_only_quiet++;
      end
    end
  endfunction

  // Rule of the Interface specification, section 4.9, besides the model's
  // values. Group 16, at least two live codewords outside the ignore mask: a
  // single-device fault is corrected, no live granule is reported
  // uncorrectable and no UNCORRECTABLE record is due. Group 17, one live
  // codeword with the fault in it (case (a)): corrected on the live
  // codeword's device, unless a hole left in the check misses that device,
  // the limit of the rule, which is reported uncorrectable. Group 17, every
  // live codeword clean (case (b)): nothing corrected, no record, the live
  // granules not flagged.
  function automatic void stale_tally(input expect_t item);
    int         index;
    logic [7:0] live;
    logic       quiet;
    live  = ~item.hole & ~item.ignore;
    quiet = (item.erred & live) == '0;
    index = item.group == GROUP_STALE ? 0 : (quiet ? 2 : 1);
    stale_sent[index]++;
    if (out_corrected) begin
      stale_corrected[index]++;
    end
    if (out_uncorr_checked) begin
      stale_records[index]++;
    end
    if ((out_uncorr & live) != '0) begin
      stale_live_bad[index]++;
    end
    if (item.group == GROUP_STALE) begin
      // Errors in holes left out alone: no correction and no record
      if ((item.erred & ~item.left) == '0) begin
        stale_only++;
        if (!out_corrected && !out_uncorr_checked && out_uncorr == item.left) begin
          stale_only_clean++;
        end else begin
          fail($sformatf("meta %0d: holes %h alone not left out as ignored codewords",
                         out_meta, item.left));
        end
      end
      if (out_uncorr_checked || (out_uncorr & live) != '0) begin
        fail($sformatf("meta %0d: single-device fault beside stale holes %h not corrected",
                       out_meta, item.hole));
      end
      // The filed case with an error in every codeword, or in one live one
      if (item.hole == FILED_HOLE && item.ignore == '0 && (item.erred & ~FILED_STALE) != '0) begin
        bit whole;
        whole = item.erred != '1;
        filed_sent[whole]++;
        if (out_corrected && (out_uncorr & live) == '0) begin
          filed_devices[whole][out_device] = 1'b1;
        end
      end
    end else if (quiet) begin
      if (out_corrected || out_uncorr_checked || (out_uncorr & live) != '0 || out_syndrome != '0)
      begin
        fail($sformatf("meta %0d: every live codeword clean, not read right with nothing corrected",
                       out_meta));
      end
      if (item.hole == FILED_HOLE && item.ignore == '0) begin
        filed_b_sent++;
        if (!out_corrected && !out_uncorr_checked && out_syndrome == '0) begin
          filed_b_quiet++;
        end
      end
    end else begin
      if (item.own_corrected) begin
        if (!out_corrected || out_device !== item.own_device || out_uncorr_checked
            || (out_uncorr & live) != '0) begin
          fail($sformatf("meta %0d: fault beside one live codeword not corrected on device %0d",
                         out_meta, item.own_device));
        end
      end else begin
        stale_limit++;
        if (out_corrected || !out_uncorr_checked || (out_uncorr & live) != live) begin
          fail($sformatf("meta %0d: fault in the limit of the rule not reported uncorrectable",
                         out_meta));
        end
      end
      if (item.hole == FILED_A_HOLE && item.ignore == '0 && item.erred == '1) begin
        filed_a_sent++;
        if (out_corrected && (out_uncorr & live) == '0) begin
          filed_a_devices[out_device] = 1'b1;
        end
      end
    end
  endfunction

  // Only live granules outside the ignore mask reach a requester
  function automatic void two_tally(input expect_t item);
    logic [7:0] wrong;
    logic       miscorrected;
    for (int j = 0; j < CODEWORDS; j++) begin
      wrong[j] = out_data[64*j+:64] !== item.original[64*j+:64];
    end
    miscorrected = (wrong & ~(out_uncorr | out_poisoned) & item.used) != '0;
    two_sent[item.burst_class]++;
    if (miscorrected) begin
      two_miscorrected[item.burst_class]++;
    end else if ((out_uncorr & item.used) != '0) begin
      two_uncorr[item.burst_class]++;
    end else begin
      two_intact[item.burst_class]++;
    end
    if (miscorrected !== item.model_miscorrected) begin
      fail($sformatf(
           "two-device fault %0d: miscorrection %b, model %b",
           item.two_index,
           miscorrected,
           item.model_miscorrected
           ));
    end
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Products with the locators, for the live rule
  logic [7:0] locator_product[DEVICES][256];

  function automatic logic [7:0] field_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) begin
        product ^= shifted;
      end
      shifted = {shifted[6:0], 1'b0} ^ (shifted[7] ? FIELD_LOW : 8'h00);
    end
    return product;
  endfunction

  task automatic make_products();
    for (int k = 0; k < DEVICES; k++) begin
      for (int v = 0; v < 256; v++) begin
        locator_product[k][v] = field_mul(8'(v), LOCATORS[k]);
      end
    end
  endtask

  // S0 and S1 of codeword j (Interface specification, section 4.7)
  function automatic logic [15:0] syndromes_of(input logic [DS_DATA_W-1:0] data,
                                               input logic [DS_USER_W-1:0] user, input int j);
    logic [7:0] s0;
    logic [7:0] s1;
    s0 = '0;
    s1 = '0;
    for (int k = 0; k < DEVICES; k++) begin
      logic [7:0] sym;
      if (k < DATA_DEVICES) begin
        sym = {data[32*(2*j+1)+4*k+:4], data[32*(2*j)+4*k+:4]};
      end else begin
        sym = {user[8*(2*j+1)+4*(k-DATA_DEVICES)+:4], user[8*(2*j)+4*(k-DATA_DEVICES)+:4]};
      end
      s0 ^= sym;
      s1 ^= locator_product[k][sym];
    end
    return {s0, s1};
  endfunction

  typedef logic [CODEWORDS-1:0][15:0] burst_syndromes_t;

  function automatic burst_syndromes_t syndromes_all(input logic [DS_DATA_W-1:0] data,
                                                     input logic [DS_USER_W-1:0] user);
    burst_syndromes_t syndromes;
    for (int j = 0; j < CODEWORDS; j++) begin
      syndromes[j] = syndromes_of(data, user, j);
    end
    return syndromes;
  endfunction

  // Clean or poisoned
  function automatic logic quiet_of(input logic [15:0] syndrome);
    return syndrome[15:8] == '0 && (syndrome[7:0] == '0 || syndrome[7:0] == POISON_SYNDROME);
  endfunction

  // Devices k of a plain error: S1 = S0 L[k]
  function automatic logic [DEVICES-1:0] plain_of(input logic [15:0] syndrome);
    logic [DEVICES-1:0] fits;
    for (int k = 0; k < DEVICES; k++) begin
      fits[k] = syndrome[15:8] != '0 && locator_product[k][syndrome[15:8]] == syndrome[7:0];
    end
    return fits;
  endfunction

  // Devices j of a poisoned codeword's error: S1 + 0xEE = S0 L[j]
  function automatic logic [DEVICES-1:0] reading_of(input logic [15:0] syndrome);
    logic [DEVICES-1:0] fits;
    for (int k = 0; k < DEVICES; k++) begin
      fits[k] = syndrome[15:8] != '0
             && locator_product[k][syndrome[15:8]] == (syndrome[7:0] ^ POISON_SYNDROME);
    end
    return fits;
  endfunction

  // Devices that a codeword fits in normal mode, every device when clean or
  // poisoned; a hole also fits a poisoned codeword with one device's error
  function automatic logic [DEVICES-1:0] fits_of(input logic [15:0] syndrome, input bit hole);
    if (quiet_of(syndrome)) begin
      return '1;
    end
    return plain_of(syndrome) | (hole ? reading_of(syndrome) : '0);
  endfunction

  // Codewords with errors: neither clean nor poisoned
  function automatic logic [7:0] erred_of(input logic [DS_DATA_W-1:0] data,
                                          input logic [DS_USER_W-1:0] user);
    burst_syndromes_t syndromes;
    logic [7:0]       erred;
    syndromes = syndromes_all(data, user);
    for (int j = 0; j < CODEWORDS; j++) begin
      erred[j] = !quiet_of(syndromes[j]);
    end
    return erred;
  endfunction

  // Holes left out of the device check in normal mode (Interface
  // specification, section 4.9): a hole with errors outside the ignore mask
  // when (1) no live codeword outside the ignore mask has errors, (2) it
  // fits no device, (3) at least two live codewords lie outside the ignore
  // mask and it fits no device of their intersection, or (4) exactly one
  // does, it misses that codeword's devices and another hole with errors
  // fits one of them
  function automatic logic [7:0] left_from(input burst_syndromes_t syndromes,
                                           input logic [7:0] ignore, input logic [7:0] hole);
    logic [7:0]         left;
    logic [DEVICES-1:0] common;
    logic               live_errors;
    logic               named;
    int                 live;
    left        = '0;
    common      = '1;
    live        = 0;
    live_errors = 1'b0;
    named       = 1'b0;
    for (int j = 0; j < CODEWORDS; j++) begin
      if (!ignore[j] && !hole[j]) begin
        live++;
        common &= fits_of(syndromes[j], 1'b0);
        live_errors |= !quiet_of(syndromes[j]);
      end
    end
    for (int j = 0; j < CODEWORDS; j++) begin
      if (hole[j] && !ignore[j] && !quiet_of(syndromes[j])
          && (fits_of(syndromes[j], 1'b1) & common) != '0) begin
        named = 1'b1;
      end
    end
    for (int j = 0; j < CODEWORDS; j++) begin
      logic [DEVICES-1:0] fits;
      logic               apart;
      fits  = fits_of(syndromes[j], 1'b1);
      apart = (fits & common) == '0;
      left[j] = hole[j] && !ignore[j] && !quiet_of(syndromes[j])
             && (!live_errors || fits == '0 || (live >= 2 && apart)
                 || (live == 1 && apart && named));
    end
    return left;
  endfunction

  // Normal-mode outcome by the testbench's own reading of section 4.9: the
  // check intersects the sets of the codewords outside the ignore mask and
  // the holes left out; it fails when the intersection is empty and a
  // codeword with errors fits a device. A correction names the device of a
  // live codeword's error, and a hole corrected on the device of its
  // poisoned reading is returned as poisoned.
  function automatic void own_outcome(input logic [DS_DATA_W-1:0] data,
                                      input logic [DS_USER_W-1:0] user, input logic [7:0] ignore,
                                      input logic [7:0] hole, inout expect_t item);
    burst_syndromes_t   syndromes;
    logic [7:0]         checked;
    logic [7:0]         poison;
    logic [DEVICES-1:0] common;
    logic               consistent;
    logic               mismatch;
    logic               live_errors;
    int                 live_device;
    syndromes   = syndromes_all(data, user);
    item.left   = left_from(syndromes, ignore, hole);
    checked     = ~ignore & ~item.left;
    common      = '1;
    consistent  = 1'b0;
    live_errors = 1'b0;
    live_device = -1;
    for (int j = 0; j < CODEWORDS; j++) begin
      item.erred[j] = !quiet_of(syndromes[j]);
      poison[j]     = syndromes[j] == {8'h00, POISON_SYNDROME};
      if (checked[j]) begin
        common &= fits_of(syndromes[j], hole[j]);
        if (item.erred[j]) begin
          consistent |= fits_of(syndromes[j], hole[j]) != '0;
          if (!hole[j]) begin
            live_errors = 1'b1;
            for (int k = DEVICES - 1; k >= 0; k--) begin
              if (plain_of(syndromes[j])[k]) begin
                live_device = k;
              end
            end
          end
        end
      end
    end
    mismatch           = common == '0 && consistent;
    item.own_corrected = !mismatch && common != '0 && (item.erred & checked) != '0;
    item.own_device    = '0;
    if (item.own_corrected) begin
      if (!live_errors || $countones(common) != 1 || live_device < 0 || !common[live_device])
      begin
        fail($sformatf("own rule: burst corrected on devices %b, live codeword names %0d",
                       common, live_device));
      end
      for (int k = DEVICES - 1; k >= 0; k--) begin
        if (common[k]) begin
          item.own_device = 4'(k);
        end
      end
    end
    for (int j = 0; j < CODEWORDS; j++) begin
      if (!checked[j]) begin
        item.own_uncorr[j] = item.erred[j];
      end else if (mismatch) begin
        item.own_uncorr[j] = !poison[j];
      end else begin
        item.own_uncorr[j] = common == '0 && item.erred[j];
      end
      item.own_poisoned[j] = poison[j] || (item.own_corrected && checked[j] && item.erred[j]
                                           && hole[j] && !plain_of(syndromes[j])[item.own_device]);
    end
    item.normal = 1'b1;
  endfunction

  // An UNCORRECTABLE record is due for an uncorrectable codeword outside the
  // ignore mask that is not a hole left out. Each hole left out must be
  // uncorrectable in the model.
  function automatic logic uncorr_checked_of(input logic [7:0] left, input logic [7:0] ignore,
                                             input logic [7:0] exp_uncorr);
    if ((left & ~exp_uncorr) != '0) begin
      fail($sformatf("holes %h left out, model uncorrectable %h", left, exp_uncorr));
    end
    return (exp_uncorr & ~ignore & ~left) != '0;
  endfunction

  // Inputs change on the falling edge only
  task automatic idle();
    in_valid  = 1'b0;
    in_data   = 'x;
    in_user   = 'x;
    in_ignore = 'x;
    in_hole   = 'x;
    in_subch  = 1'bx;
    in_rank   = 1'bx;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) begin
      @(negedge clk);
      idle();
      @(posedge clk);
    end
  endtask

  task automatic drain();
    wait_cycles(1);
    while (pending.size() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(2);
  endtask

  // Drive one burst for the next edge
  task automatic send(input logic [DS_DATA_W-1:0] data, input logic [DS_USER_W-1:0] user,
                      input logic subch, input logic rank, input logic [7:0] ignore,
                      input logic [7:0] hole, input expect_t item, input bit is_long);
    @(negedge clk);
    in_valid    = 1'b1;
    in_data     = data;
    in_user     = user;
    in_subch    = subch;
    in_rank     = rank;
    in_ignore   = ignore;
    in_hole     = hole;
    in_meta     = meta_next;
    staged      = item;
    staged_long = is_long;
    meta_next++;
    @(posedge clk);
  endtask

  function automatic expect_t expect_of(input vector_t vector);
    expect_t item;
    item                    = '{default: '0};
    item.data               = vector.exp_data;
    item.uncorr             = vector.exp_uncorr;
    item.poisoned           = vector.exp_poisoned;
    item.corrected          = vector.exp_corrected[0];
    item.device             = vector.exp_device;
    item.syndrome           = vector.exp_syndrome;
    item.check_data         = 1'b1;
    item.check_syndrome     = 1'b1;
    item.out_edge           = 0;
    item.original           = '0;
    item.two_index          = -1;
    item.vector_index       = -1;
    item.model_miscorrected = 1'b0;
    item.used               = ~vector.hole & ~vector.ignore;
    item.burst_class        = 0;
    item.group              = int'(vector.group);
    item.hole               = vector.hole;
    item.ignore             = vector.ignore;
    if (vector.erase[0]) begin
      item.erred = erred_of(vector.data, vector.user);
      item.left  = '0;
    end else begin
      own_outcome(vector.data, vector.user, vector.ignore, vector.hole, item);
    end
    item.uncorr_checked     = uncorr_checked_of(item.left, vector.ignore, vector.exp_uncorr);
    item.tally              = tally_on;
    return item;
  endfunction

  task automatic send_vector(input vector_t vector, input int index = -1);
    expect_t item;
    item              = expect_of(vector);
    item.vector_index = index;
    send(vector.data, vector.user, vector.subch[0], vector.rank[0], vector.ignore, vector.hole,
         item, vector.exp_long[0]);
  endtask

  // A zero burst with one symbol error on a device, corrected to zero
  task automatic send_device_error(input logic subch, input logic rank, input int device);
    logic    [DS_DATA_W-1:0] data;
    logic    [DS_USER_W-1:0] user;
    expect_t                 item;
    data = '0;
    user = '0;
    if (device < DATA_DEVICES) begin
      data[4*device] = 1'b1;
    end else begin
      user[4*(device-DATA_DEVICES)] = 1'b1;
    end
    item                = '{default: '0};
    item.corrected      = 1'b1;
    item.device         = 4'(device);
    item.check_data     = 1'b1;
    item.check_syndrome = 1'b0;
    item.used           = '1;
    item.two_index      = -1;
    item.vector_index   = -1;
    send(data, user, subch, rank, '0, '0, item, 1'b1);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    idle();
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(1);
    foreach (model_count[i]) begin
      model_count[i] = 0;
    end
    ev_seen = 0;
  endtask

  task automatic check_counts(input string where, input logic [ALL_DEVICES-1:0] exp_failed);
    for (int i = 0; i < ALL_DEVICES; i++) begin
      if (int'(dev_count[i]) != model_count[i]) begin
        fail($sformatf(
             "%s: device %0d count %0d, expected %0d", where, i, dev_count[i], model_count[i]));
      end
    end
    if (failed !== exp_failed) begin
      fail($sformatf("%s: failed %h, expected %h", where, failed, exp_failed));
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  int vector_count;
  int two_count;

  task automatic load_vectors(input string dir, input bit two_device, input bit holes);
    foreach (vector_mem[i]) vector_mem[i] = '0;
    $readmemh({dir, "/ck_vectors.hex"}, vector_mem);
    $readmemh({dir, "/ck_encode.hex"}, encode_mem);
    vector_count = 0;
    while (vector_count < MAX_VECTORS && vector_mem[vector_count][$bits(
        vector_t
    )-1-:8] != 0) begin
      vector_count++;
    end
    if (vector_count < 500) begin
      fail($sformatf("only %0d vectors read from %s", vector_count, dir));
      $fatal(1, "TEST FAILED");
    end
    if (two_device) begin
      foreach (two_mem[i]) two_mem[i] = '0;
      $readmemh({dir, holes ? "/ck_two_device_holes.hex" : "/ck_two_device.hex"}, two_mem);
      two_count = 0;
      while (two_count < MAX_TWO && two_mem[two_count] != '0) begin
        two_count++;
      end
      if (two_count != (holes ? 3 : 1) * TWO_PER_CLASS) begin
        fail($sformatf("only %0d two-device faults read", two_count));
        $fatal(1, "TEST FAILED");
      end
    end
  endtask

  task automatic phase_encode();
    for (int i = 0; i < vector_count; i++) begin
      encode_t vector;
      vector = encode_t'(encode_mem[i]);
      enc_data = vector.data;
      enc_poison = vector.poison;
      #1;
      if (enc_user !== vector.user) begin
        fail($sformatf("encoder vector %0d: user %h expected %h", i, enc_user, vector.user));
      end
    end
    $display("encoder: %0d bursts checked", vector_count);
  endtask

  task automatic phase_normal();
    int      sent;
    int      order  [$];
    int      clean  [$];
    int      faulty [$];
    vector_t vector;
    sent = 0;
    corr_limit = '0;
    reset_dut();
    for (int i = 0; i < vector_count; i++) begin
      vector = vector_t'(vector_mem[i]);
      if (!vector.erase[0] && vector.group != GROUP_SWITCH) begin
        order.push_back(i);
        if (vector.exp_long[0]) begin
          faulty.push_back(i);
        end else begin
          clean.push_back(i);
        end
      end
    end
    order.shuffle();
    pass_vectors = order.size();

    // Random order and gaps; the stale-hole tallies count this pass
    tally_on = 1'b1;
    foreach (order[n]) begin
      send_vector(vector_t'(vector_mem[order[n]]), order[n]);
      sent++;
      wait_cycles($urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, 3));
    end
    drain();
    tally_on = 1'b0;

    // Clean bursts that meet a corrected one at the output
    for (int n = 0; n < 32; n++) begin
      send_vector(vector_t'(vector_mem[faulty[$urandom_range(0, faulty.size()-1)]]));
      wait_cycles(n % 2);
      send_vector(vector_t'(vector_mem[clean[$urandom_range(0, clean.size()-1)]]));
      send_vector(vector_t'(vector_mem[clean[$urandom_range(0, clean.size()-1)]]));
      sent += 3;
    end
    drain();
    check_counts("normal mode", '0);
    $display("normal mode: %0d bursts", sent);
  endtask

  // Erasure vectors run with a limit of two; a set is put into erasure mode
  // by two corrected bursts on the wanted device
  task automatic phase_erasure();
    int                     mode       [4];
    logic [ALL_DEVICES-1:0] exp_failed;
    int                     sent;
    int                     resets;
    sent = 0;
    resets = 0;
    corr_limit = 16'd2;
    reset_dut();
    mode = '{-1, -1, -1, -1};
    exp_failed = '0;
    for (int i = 0; i < vector_count; i++) begin
      vector_t vector;
      int      set;
      vector = vector_t'(vector_mem[i]);
      if (!vector.erase[0] || (vector.group != GROUP_ERASE && vector.group != GROUP_ERASE_HOLE))
      begin
        continue;
      end
      set = int'(vector.subch[0]) * 2 + int'(vector.rank[0]);
      if (mode[set] != int'(vector.failed)) begin
        if (mode[set] != -1) begin
          drain();
          check_counts("erasure mode", exp_failed);
          reset_dut();
          resets++;
          mode = '{-1, -1, -1, -1};
          exp_failed = '0;
        end
        repeat (2) begin
          send_device_error(vector.subch[0], vector.rank[0], int'(vector.failed));
        end
        drain();
        exp_failed[dev_index(vector.subch[0], vector.rank[0], vector.failed)] = 1'b1;
        check_counts("erasure set-up", exp_failed);
        mode[set] = int'(vector.failed);
      end
      send_vector(vector);
      sent++;
      wait_cycles($urandom_range(0, 2));
    end
    drain();
    check_counts("erasure mode", exp_failed);
    if (ev_seen != $countones(exp_failed)) begin
      fail($sformatf("%0d device-failed events, expected %0d", ev_seen, $countones(exp_failed)));
    end
    $display("erasure mode: %0d bursts, %0d resets", sent, resets);
  endtask

  // Device 2 reaches the limit while two device 5 corrections are in flight
  task automatic phase_switch();
    vector_t                   normal_five;
    vector_t                   erased_five;
    vector_t                   normal_two;
    int                        found;
    logic    [ALL_DEVICES-1:0] exp_failed;
    found = 0;
    for (int i = 0; i < vector_count; i++) begin
      vector_t vector;
      vector = vector_t'(vector_mem[i]);
      if (vector.group == GROUP_SWITCH) begin
        case (found)
          0:       normal_five = vector;
          1:       erased_five = vector;
          default: normal_two = vector;
        endcase
        found++;
      end
    end
    if (found != 3 || normal_five.exp_device != 4'd5 || erased_five.exp_uncorr == '0
        || normal_two.exp_device != 4'd2) begin
      fail("switch vectors missing");
      return;
    end

    corr_limit = 16'd3;
    reset_dut();
    send_vector(normal_five);
    send_vector(normal_two);
    send_vector(normal_two);
    drain();
    check_counts("before the switch", '0);

    // Third device 2 correction, then two bursts that still see normal mode
    send_vector(normal_two);
    send_vector(normal_five);
    send_vector(normal_five);
    send_vector(erased_five);
    drain();
    exp_failed = '0;
    exp_failed[dev_index(1'b0, 1'b0, 4'd2)] = 1'b1;
    exp_failed[dev_index(1'b0, 1'b0, 4'd5)] = 1'b1;
    check_counts("after the switch", exp_failed);
    if (ev_seen != 2) begin
      fail($sformatf("%0d device-failed events, expected 2", ev_seen));
    end

    // Erasure stays on device 2
    send_vector(erased_five);
    send_vector(normal_two);
    drain();
    check_counts("after the switch", exp_failed);
    $display("mode switch: checked");
  endtask

  // A clean hole 7 that fits devices 7 and 8 beside clean live codewords,
  // read again and again with a limit of four, is counted on no device;
  // device 8 then failing whole is counted on device 8 and marked failed,
  // and the bursts that follow are corrected by its erasure; device 7 is
  // never counted or marked
  task automatic phase_two_fits();
    vector_t                hole_alone[$];
    vector_t                whole     [$];
    vector_t                erased    [$];
    logic [ALL_DEVICES-1:0] exp_failed;
    for (int i = 0; i < vector_count; i++) begin
      vector_t vector;
      vector = vector_t'(vector_mem[i]);
      if (vector.group != GROUP_TWO_FITS) begin
        continue;
      end
      if (vector.erase[0]) begin
        erased.push_back(vector);
      end else if ((erred_of(vector.data, vector.user) & ~vector.hole) == '0) begin
        hole_alone.push_back(vector);
      end else begin
        whole.push_back(vector);
      end
    end
    if (hole_alone.size() != 4 || whole.size() != 4 || erased.size() != 8
        || erased[0].failed != 4'd8) begin
      fail("vectors of the hole that fits devices 7 and 8 missing");
      return;
    end

    corr_limit = 16'd4;
    reset_dut();
    repeat (6) begin
      foreach (hole_alone[n]) begin
        send_vector(hole_alone[n]);
      end
    end
    drain();
    exp_failed = '0;
    check_counts("hole that fits devices 7 and 8", exp_failed);

    // Four corrections on device 8 reach the limit
    foreach (whole[n]) begin
      send_vector(whole[n]);
      wait_cycles(n % 2);
    end
    drain();
    exp_failed[dev_index(1'b0, 1'b0, 4'd8)] = 1'b1;
    check_counts("device 8 failing whole", exp_failed);
    if (ev_seen != 1) begin
      fail($sformatf("%0d device-failed events, expected 1", ev_seen));
    end

    repeat (2) begin
      foreach (erased[n]) begin
        send_vector(erased[n]);
      end
    end
    drain();
    check_counts("erasure of device 8", exp_failed);
    $display("hole that fits devices 7 and 8: checked");
  endtask

  // Saturation at 65535 with the limit at the top of the range
  task automatic phase_saturate();
    logic [ALL_DEVICES-1:0] exp_failed;
    corr_limit = 16'hFFFF;
    reset_dut();
    for (int i = 0; i < 65540; i++) begin
      send_device_error(1'b1, 1'b0, 9);
    end
    drain();
    exp_failed = '0;
    exp_failed[dev_index(1'b1, 1'b0, 4'd9)] = 1'b1;
    check_counts("saturation", exp_failed);
    if (dev_count[dev_index(1'b1, 1'b0, 4'd9)] != 16'hFFFF || ev_seen != 1) begin
      fail("counter did not saturate at 65535 with one event");
    end
    $display("saturation: checked");
  endtask

  task automatic phase_two_device();
    logic [7:0] devices[2];
    corr_limit = '0;
    reset_dut();
    for (int i = 0; i < two_count; i++) begin
      two_t                    fault;
      vector_t                 base;
      logic    [DS_DATA_W-1:0] data;
      logic    [DS_USER_W-1:0] user;
      expect_t                 item;
      logic    [         63:0] symbols[2];
      fault = two_t'(two_mem[i]);
      base = vector_t'(vector_mem[fault.pool]);
      data = base.data;
      user = base.user;
      // Poisoned codewords: POISON_CONSTANT in both check symbols
      for (int j = 0; j < CODEWORDS; j++) begin
        if (fault.poisoned[j]) begin
          for (int e = 0; e < 2; e++) begin
            user[8*(2*j)+4*e+:4]   ^= POISON_CONSTANT[3:0];
            user[8*(2*j+1)+4*e+:4] ^= POISON_CONSTANT[7:4];
          end
        end
      end
      devices[0] = 8'(fault.device_a);
      devices[1] = 8'(fault.device_b);
      symbols[0] = fault.errors_a;
      symbols[1] = fault.errors_b;
      for (int n = 0; n < 2; n++) begin
        for (int j = 0; j < CODEWORDS; j++) begin
          logic [7:0] sym;
          sym = symbols[n][8*j+:8];
          if (devices[n] < DATA_DEVICES) begin
            data[32*(2*j)+4*devices[n]+:4] ^= sym[3:0];
            data[32*(2*j+1)+4*devices[n]+:4] ^= sym[7:4];
          end else begin
            user[8*(2*j)+4*(devices[n]-DATA_DEVICES)+:4] ^= sym[3:0];
            user[8*(2*j+1)+4*(devices[n]-DATA_DEVICES)+:4] ^= sym[7:4];
          end
        end
      end
      item                    = '{default: '0};
      item.uncorr             = fault.exp_uncorr;
      item.hole               = fault.hole;
      item.ignore             = fault.ignore;
      own_outcome(data, user, fault.ignore, fault.hole, item);
      item.uncorr_checked     = uncorr_checked_of(item.left, fault.ignore, fault.exp_uncorr);
      item.poisoned           = fault.exp_poisoned;
      item.corrected          = fault.exp_corrected[0];
      item.device             = fault.exp_device;
      item.check_data         = 1'b0;
      item.check_syndrome     = 1'b0;
      item.used               = ~fault.hole & ~fault.ignore;
      item.burst_class        = int'(fault.burst_class);
      item.original           = base.data;
      item.two_index          = i;
      item.vector_index       = -1;
      item.model_miscorrected = fault.exp_miscorrected[0];
      send(data, user, 1'b0, 1'b0, fault.ignore, fault.hole, item, 1'b1);
    end
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  string dir;
  bit    two_device;
  bit    holes;
  string class_names[CLASSES] = '{
      "no holes",
      "one live granule beside clean holes",
      "one live granule beside poisoned holes",
      "mixed"
  };

  initial begin
    edge_count       = 0;
    errors           = 0;
    outputs          = 0;
    meta_next        = '0;
    latency_clean    = 0;
    latency_long     = 0;
    latency_delayed  = 0;
    foreach (two_sent[c]) begin
      two_sent[c]         = 0;
      two_uncorr[c]       = 0;
      two_intact[c]       = 0;
      two_miscorrected[c] = 0;
    end
    foreach (stale_sent[g]) begin
      stale_sent[g]      = 0;
      stale_corrected[g] = 0;
      stale_records[g]   = 0;
      stale_live_bad[g]  = 0;
    end
    stale_only       = 0;
    stale_only_clean = 0;
    stale_limit      = 0;
    filed_sent       = '{0, 0};
    filed_devices    = '{'0, '0};
    filed_a_sent     = 0;
    filed_a_devices  = '0;
    filed_b_sent     = 0;
    filed_b_quiet    = 0;
    hole_only_sent   = 0;
    hole_only_quiet  = 0;
    two_failed       = '{default: 0};
    pass_vectors     = 0;
    tally_on         = 1'b0;
    make_products();
    staged_long      = 1'b0;
    rst_n            = 1'b0;
    corr_limit       = '0;
    in_meta          = '0;
    idle();
    if (!$value$plusargs("vectors=%s", dir)) begin
      dir = "dv/tests/cases";
    end
    two_device = $test$plusargs("two_device");
    holes = $test$plusargs("holes");
    load_vectors(dir, two_device, holes);

    if (two_device) begin
      phase_two_device();
      for (int c = holes ? 1 : 0; c < (holes ? CLASSES : 1); c++) begin
        $display(
            "FIGURE two-device faults, class %0d (%s): %0d, reported uncorrectable %0d, poisoned only or live data intact %0d, miscorrected %0d",
            c, class_names[c], two_sent[c], two_uncorr[c], two_intact[c], two_miscorrected[c]);
        $display("FIGURE two-device detection rate, class %0d (%s): %0.3f%%", c, class_names[c],
                 100.0 * real'(two_sent[c] - two_miscorrected[c]) / real'(two_sent[c]));
        if (two_sent[c] != TWO_PER_CLASS) begin
          fail($sformatf("class %0d: %0d two-device faults decoded", c, two_sent[c]));
        end else if (real'(two_sent[c] - two_miscorrected[c]) < 0.99 * real'(two_sent[c])) begin
          fail($sformatf("class %0d: two-device detection below 99%%", c));
        end
      end
    end else begin
      phase_encode();
      phase_normal();
      $display(
          "FIGURE stale holes, at least two live codewords outside the ignore mask: %0d bursts, %0d corrected, %0d UNCORRECTABLE records, %0d with a live granule reported uncorrectable",
          stale_sent[0], stale_corrected[0], stale_records[0], stale_live_bad[0]);
      $display(
          "FIGURE stale holes with errors and no other codeword with errors: %0d bursts, %0d with no correction, no UNCORRECTABLE record and only the holes left out uncorrectable",
          stale_only, stale_only_clean);
      $display(
          "FIGURE stale holes, filed case (live codewords 0 to 2, 5 and 6, stale holes 3 and 4, hole 7), an error in every codeword: %0d bursts, corrected on %0d of %0d devices",
          filed_sent[0], $countones(filed_devices[0]), DEVICES);
      $display(
          "FIGURE stale holes, filed case, an error in one live codeword: %0d bursts, corrected on %0d of %0d devices",
          filed_sent[1], $countones(filed_devices[1]), DEVICES);
      $display(
          "FIGURE one live codeword outside the ignore mask with the fault in it, case (a): %0d bursts, %0d corrected, %0d UNCORRECTABLE records, %0d in the limit of the rule reported uncorrectable",
          stale_sent[1], stale_corrected[1], stale_records[1], stale_limit);
      $display(
          "FIGURE layout of filed case (a) (live codeword 0, holes 1 to 7), an error in every codeword: %0d bursts, corrected on %0d of %0d devices",
          filed_a_sent, $countones(filed_a_devices), DEVICES);
      $display(
          "FIGURE every live codeword clean beside stale holes, case (b): %0d bursts, %0d corrected, %0d UNCORRECTABLE records, %0d with a live granule reported uncorrectable",
          stale_sent[2], stale_corrected[2], stale_records[2], stale_live_bad[2]);
      $display(
          "FIGURE layout of filed case (b) (live codewords 0 to 2, 5 and 6), every live codeword clean: %0d bursts, %0d read right with nothing corrected and no record",
          filed_b_sent, filed_b_quiet);
      if (stale_sent[0] == 0 || stale_sent[1] == 0 || stale_sent[2] == 0 || stale_only == 0
          || stale_limit == 0 || filed_devices[0] != '1 || filed_a_devices != '1
          || filed_b_sent == 0) begin
        fail("a stale-hole case was not reached");
      end
      phase_erasure();
      phase_switch();
      phase_two_fits();
      phase_saturate();
      $display(
          "FIGURE decoder latency: clean 1 cycle (%0d bursts), corrected 3 cycles (%0d), clean after corrected 3 cycles (%0d)",
          latency_clean, latency_long, latency_delayed);
      if (latency_clean == 0 || latency_long == 0 || latency_delayed == 0) begin
        fail("a latency case was not reached");
      end
    end

    $display(
        "FIGURE bursts in normal mode with no error in a live codeword outside the ignore mask: %0d, %0d of them not corrected",
        hole_only_sent, hole_only_quiet);
    if (two_device) begin
      for (int c = holes ? 1 : 0; c < (holes ? CLASSES : 1); c++) begin
        $display("FIGURE two-device faults with a failed check, class %0d: %0d", c,
                 two_failed[c]);
      end
    end else begin
      int per_group[int];
      string groups;
      foreach (vector_failed[i]) begin
        per_group[vector_failed[i]] = per_group.exists(vector_failed[i])
            ? per_group[vector_failed[i]] + 1 : 1;
      end
      groups = "";
      foreach (per_group[g]) begin
        groups = {groups, $sformatf(" group %0d: %0d", g, per_group[g])};
      end
      $display("FIGURE vectors with a failed check in the random-order pass: %0d of %0d;%s",
               vector_failed.size(), pass_vectors, groups);
    end
    if ((!two_device || holes) && hole_only_sent == 0) begin
      fail("no burst with errors in holes only");
    end
    if (outputs == 0) begin
      fail("no output seen");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
