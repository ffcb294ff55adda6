// ============================================================================
// mcc_chipkill.sv : RS(10,8) burst decoder, device counts and erasure
// ============================================================================

module mcc_chipkill
  import mcc_pkg::*;
  import mcc_gf_pkg::*;
#(
    parameter int META_W = 16
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_corr_limit,

    // Received burst; o_in_ready is held high
    input  logic                 i_valid,
    output logic                 o_in_ready,
    input  logic [DS_DATA_W-1:0] i_data,
    input  logic [DS_USER_W-1:0] i_user,
    // Subchannel, rank, ignore and hole masks come a cycle after i_valid,
    // with the burst in stage 1
    input  logic                 i_s1_subch,
    input  logic                 i_s1_rank,
    input  logic [CODEWORDS-1:0] i_s1_ignore,
    input  logic [CODEWORDS-1:0] i_s1_hole,
    input  logic [   META_W-1:0] i_meta,

    // Clean bursts one cycle later, corrected ones three
    output logic                 o_valid,
    output logic [DS_DATA_W-1:0] o_data,
    output logic [CODEWORDS-1:0] o_uncorr,
    output logic                 o_uncorr_checked,  // an uncorrectable one inside the check
    output logic [CODEWORDS-1:0] o_poisoned,
    output logic                 o_corrected,
    output logic [DEV_IDX_W-1:0] o_device,
    output logic [         15:0] o_syndrome,
    output logic [   META_W-1:0] o_meta,
    // What leaves next cycle, for registers of the caller
    output logic                 o_valid_nxt,
    output logic                 o_late_nxt,        // from stage 3
    output logic [   META_W-1:0] o_meta_nxt,

    // Device state
    output logic [ALL_DEVICES-1:0][15:0] o_dev_count,
    output logic [ALL_DEVICES-1:0]       o_failed,
    output logic                         o_ev_dev_failed
);

  localparam int CW_DATA_W = DS_DATA_W / CODEWORDS;
  localparam int RANK_SETS = SUBCHANNELS * RANKS;
  localparam int COUNT_W = 16;

  typedef logic [$clog2(RANK_SETS)-1:0] rank_set_t;

  // ==========================================================================
  // Stage 1: syndromes
  // ==========================================================================

  gf_t  [CODEWORDS-1:0] in_s0;
  gf_t  [CODEWORDS-1:0] in_s1;
  logic                 in_clean;

  for (genvar j = 0; j < CODEWORDS; j++) begin : g_syndrome
    mcc_ck_syndrome u_syndrome (
        .i_word(ck_extract(i_data, i_user, j)),
        .o_s0  (in_s0[j]),
        .o_s1  (in_s1[j])
    );
  end

  assign in_clean = (in_s0 == '0) && (in_s1 == '0);

  logic                 s1_valid_r;
  logic                 s1_clean_r;
  logic [DS_DATA_W-1:0] s1_data_r;
  logic [DS_USER_W-1:0] s1_user_r;
  gf_t  [CODEWORDS-1:0] s1_s0_r;
  gf_t  [CODEWORDS-1:0] s1_s1_r;
  logic [   META_W-1:0] s1_meta_r;

  // Every burst is taken, see the output selection below
  assign o_in_ready = 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_clean_r <= in_clean;
      s1_data_r  <= i_data;
      s1_user_r  <= i_user;
      s1_s0_r    <= in_s0;
      s1_s1_r    <= in_s1;
      s1_meta_r  <= i_meta;
    end
  end

  // ==========================================================================
  // Output selection
  // ==========================================================================

  // A clean burst leaves from stage 1 unless a corrected burst leaves stage 3
  // in the same cycle. It then takes the correction stages like any other
  // burst, which costs it two cycles but never stalls the input.
  logic s3_valid_r;
  logic s1_exit;
  logic s2_load;

  assign s1_exit = s1_valid_r && s1_clean_r && !s3_valid_r;
  assign s2_load = s1_valid_r && !s1_exit;

  // ==========================================================================
  // Stage 2: locate
  // ==========================================================================

  logic      [RANK_SETS-1:0]                erase_r;
  logic      [RANK_SETS-1:0][DEV_IDX_W-1:0] erase_dev_r;
  rank_set_t                                s1_set;

  assign s1_set = {i_s1_subch, i_s1_rank};

  logic [CODEWORDS-1:0]              loc_clean;
  logic [CODEWORDS-1:0]              loc_poison;
  logic [CODEWORDS-1:0]              loc_fix;
  logic [CODEWORDS-1:0][DEVICES-1:0] loc_where;
  logic [CODEWORDS-1:0][DEVICES-1:0] loc_where_poisoned;
  logic [CODEWORDS-1:0]              loc_errors;
  logic [CODEWORDS-1:0][DEVICES-1:0] loc_set_live;
  logic [CODEWORDS-1:0][DEVICES-1:0] loc_set_hole;

  for (genvar j = 0; j < CODEWORDS; j++) begin : g_locate
    mcc_ck_locate u_locate (
        .i_s0            (s1_s0_r[j]),
        .i_s1            (s1_s1_r[j]),
        .i_erase         (erase_r[s1_set]),
        .i_erase_dev     (erase_dev_r[s1_set]),
        .o_clean         (loc_clean[j]),
        .o_poison        (loc_poison[j]),
        .o_fix           (loc_fix[j]),
        .o_where         (loc_where[j]),
        .o_where_poisoned(loc_where_poisoned[j]),
        .o_errors        (loc_errors[j]),
        .o_set_live      (loc_set_live[j]),
        .o_set_hole      (loc_set_hole[j])
    );
  end

  // Holes with errors left out of the device check in normal mode: all of
  // them when no live codeword has errors; else those consistent with no
  // device, and those whose set misses the live intersection, given two
  // live codewords or another hole whose set meets it
  logic [CODEWORDS-1:0] live;
  logic [CODEWORDS-1:0] hole_err;
  logic                 live_err;
  logic                 live_two;
  logic [  DEVICES-1:0] live_common;
  logic [  DEVICES-1:0] hole_named;
  logic                 hole_meets;
  logic [CODEWORDS-1:0] hole_miss;
  logic [CODEWORDS-1:0] left;

  assign live     = ~(i_s1_ignore | i_s1_hole);
  assign hole_err = i_s1_hole & ~i_s1_ignore & loc_errors;
  assign live_err = (live & loc_errors) != '0;

  // At least two live codewords; intersection of their sets
  always_comb begin
    logic seen;
    seen        = 1'b0;
    live_two    = 1'b0;
    live_common = '1;
    for (int j = 0; j < CODEWORDS; j++) begin
      live_two |= seen & live[j];
      seen     |= live[j];
      if (live[j]) begin
        live_common &= loc_set_live[j];
      end
    end
  end

  // Devices named by holes with errors, formed beside the intersection
  // rather than after it, so that asking for another hole adds no depth
  always_comb begin
    hole_named = '0;
    for (int j = 0; j < CODEWORDS; j++) begin
      if (hole_err[j]) begin
        hole_named |= loc_set_hole[j];
      end
    end
  end

  assign hole_meets = (hole_named & live_common) != '0;

  // A hole that misses the intersection never meets it itself, so with one
  // live codeword any hole that meets it is another one
  always_comb begin
    for (int j = 0; j < CODEWORDS; j++) begin
      hole_miss[j] = (loc_set_hole[j] & live_common) == '0;
      left[j]      = !erase_r[s1_set] && hole_err[j]
                  && (!live_err || loc_set_hole[j] == '0
                      || (hole_miss[j] && (live_two || hole_meets)));
    end
  end

  logic                              s2_valid_r;
  logic [DS_DATA_W-1:0]              s2_data_r;
  logic [DS_USER_W-1:0]              s2_user_r;
  gf_t  [CODEWORDS-1:0]              s2_s0_r;
  gf_t  [CODEWORDS-1:0]              s2_s1_r;
  logic [CODEWORDS-1:0]              s2_clean_r;
  logic [CODEWORDS-1:0]              s2_poison_r;
  logic [CODEWORDS-1:0]              s2_fix_r;
  logic [CODEWORDS-1:0][DEVICES-1:0] s2_where_r;
  logic [CODEWORDS-1:0][DEVICES-1:0] s2_where_poisoned_r;
  logic                              s2_erase_r;
  logic                              s2_subch_r;
  logic                              s2_rank_r;
  logic [CODEWORDS-1:0]              s2_ignore_r;
  logic [CODEWORDS-1:0]              s2_left_r;
  logic [CODEWORDS-1:0]              s2_hole_r;
  logic [   META_W-1:0]              s2_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s2_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_load) begin
      s2_data_r           <= s1_data_r;
      s2_user_r           <= s1_user_r;
      s2_s0_r             <= s1_s0_r;
      s2_s1_r             <= s1_s1_r;
      s2_clean_r          <= loc_clean;
      s2_poison_r         <= loc_poison;
      s2_fix_r            <= loc_fix;
      s2_where_r          <= loc_where;
      s2_where_poisoned_r <= loc_where_poisoned;
      s2_erase_r          <= erase_r[s1_set];
      s2_subch_r          <= i_s1_subch;
      s2_rank_r           <= i_s1_rank;
      s2_ignore_r         <= i_s1_ignore;
      s2_left_r           <= left;
      s2_hole_r           <= i_s1_hole;
      s2_meta_r           <= s1_meta_r;
    end
  end

  // ==========================================================================
  // Stage 3: device check and correction
  // ==========================================================================

  logic [CODEWORDS-1:0]              checked;
  logic [CODEWORDS-1:0]              erred;
  logic [CODEWORDS-1:0]              hole_checked;
  logic [CODEWORDS-1:0][DEVICES-1:0] allowed;
  logic [  DEVICES-1:0]              common;
  logic [  DEVICES-1:0]              lowest;
  logic                              named_any;
  logic                              mismatch;
  logic [CODEWORDS-1:0]              active_fix;
  logic [CODEWORDS-1:0]              apply;
  logic [CODEWORDS-1:0][DEVICES-1:0] apply_at;
  logic [CODEWORDS-1:0]              hole_poisoned;
  logic [CODEWORDS-1:0]              cw_uncorr;
  logic [  DEVICES-1:0]              named;
  logic [DEV_IDX_W-1:0]              named_index;
  logic [DS_DATA_W-1:0]              fixed_data;
  logic [         15:0]              first_syndrome;

  // Ignored codewords and holes left out stay out of the device check
  assign checked      = ~(s2_ignore_r | s2_left_r);
  assign erred        = ~(s2_clean_r | s2_poison_r);
  assign hole_checked = s2_hole_r & checked;

  // Devices that each codeword is consistent with. A hole can also hold a
  // poisoned codeword with one device's error, so its set has two devices.
  always_comb begin
    for (int j = 0; j < CODEWORDS; j++) begin
      if (checked[j] && erred[j]) begin
        allowed[j] = s2_where_r[j] | (hole_checked[j] ? s2_where_poisoned_r[j] : '0);
      end else begin
        allowed[j] = '1;
      end
    end
  end

  always_comb begin
    common    = '1;
    named_any = 1'b0;
    for (int j = 0; j < CODEWORDS; j++) begin
      common &= allowed[j];
      if (checked[j] && erred[j] && allowed[j] != '0) begin
        named_any = 1'b1;
      end
    end
  end

  // Lowest device of the intersection
  assign lowest   = common & (~common + 1'b1);

  // In normal mode an empty intersection fails the check, because no single
  // device explains every codeword. An uncorrectable codeword alone, with no
  // codeword naming a device, fails only itself.
  assign mismatch = !s2_erase_r && named_any && (common == '0);

  always_comb begin
    for (int j = 0; j < CODEWORDS; j++) begin
      if (s2_erase_r) begin
        active_fix[j] = s2_fix_r[j] && checked[j];
        apply[j]      = active_fix[j] || s2_poison_r[j];
        apply_at[j]   = s2_where_r[j];
      end else begin
        active_fix[j] = !mismatch && named_any && checked[j] && erred[j];
        apply[j]      = active_fix[j];
        apply_at[j]   = lowest;
      end
      hole_poisoned[j] = active_fix[j] && hole_checked[j]
                      && ((s2_where_poisoned_r[j] & lowest) != '0);
    end
  end

  always_comb begin
    named = '0;
    for (int j = 0; j < CODEWORDS; j++) begin
      if (active_fix[j]) begin
        named |= apply_at[j];
      end
    end
  end

  always_comb begin
    named_index = '0;
    for (int k = 0; k < DEVICES; k++) begin
      if (named[k]) begin
        named_index = DEV_IDX_W'(k);
      end
    end
  end

  // Verdict per codeword. An ignored codeword is good only when clean or
  // poisoned, and a hole left out is never good. After a failed check
  // every other codeword is reported uncorrectable, clean ones included, and
  // nothing is corrected.
  always_comb begin
    for (int j = 0; j < CODEWORDS; j++) begin
      if (!checked[j]) begin
        cw_uncorr[j] = erred[j];
      end else if (mismatch) begin
        cw_uncorr[j] = !s2_poison_r[j];
      end else begin
        cw_uncorr[j] = erred[j] && !active_fix[j];
      end
    end
  end

  // Correction adds S0 at the named symbol; check symbols are not forwarded.
  // A hole is corrected like a live codeword, though its data is not used.
  always_comb begin
    for (int j = 0; j < CODEWORDS; j++) begin
      ck_word_t word;
      word = ck_extract(s2_data_r, s2_user_r, j);
      for (int k = 0; k < DATA_DEVICES; k++) begin
        if (apply[j] && apply_at[j][k]) begin
          word[k] ^= s2_s0_r[j];
        end
      end
      fixed_data[CW_DATA_W*j+:CW_DATA_W] = ck_data_bits(word);
    end
  end

  // Syndrome of the lowest codeword that was corrected or failed, leaving
  // out the codewords outside the check and clean codewords failed only by a
  // mismatch
  logic [CODEWORDS-1:0] reported;

  assign reported = (cw_uncorr & checked & ~s2_clean_r) | active_fix;

  always_comb begin
    first_syndrome = '0;
    for (int j = CODEWORDS - 1; j >= 0; j--) begin
      if (reported[j]) begin
        first_syndrome = {s2_s0_r[j], s2_s1_r[j]};
      end
    end
  end

  logic [DEV_IDX_W-1:0] s3_device_r;
  logic                 s3_subch_r;
  logic                 s3_rank_r;

  // The count enable has a register of its own, apart from the output flag
  logic s3_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_count_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_count_r <= s2_valid_r && (active_fix != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_device_r <= named_index;
      s3_subch_r  <= s2_subch_r;
      s3_rank_r   <= s2_rank_r;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Every output leaves a register: each takes what leaves next cycle, the
  // burst entering stage 3 (late_nxt) or else stage 1. Flags are zero unless
  // a burst leaves stage 3.
  logic                 late_nxt;
  logic                 valid_nxt;
  logic [DS_DATA_W-1:0] data_nxt;
  logic [   META_W-1:0] meta_nxt;

  logic                 out_valid_r;
  logic [DS_DATA_W-1:0] out_data_r;
  logic [CODEWORDS-1:0] out_uncorr_r;
  logic                 out_uncorr_checked_r;
  logic [CODEWORDS-1:0] out_poisoned_r;
  logic                 out_corrected_r;
  logic [DEV_IDX_W-1:0] out_device_r;
  logic [         15:0] out_syndrome_r;
  logic [   META_W-1:0] out_meta_r;

  assign late_nxt  = i_rst_n && s2_valid_r;
  assign valid_nxt = i_rst_n && (s2_valid_r || (i_valid && in_clean));
  assign data_nxt  = late_nxt ? fixed_data : i_valid ? i_data : s1_data_r;
  assign meta_nxt  = late_nxt ? s2_meta_r : i_valid ? i_meta : s1_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= data_nxt;
    out_meta_r <= meta_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (late_nxt) begin
      out_uncorr_r         <= cw_uncorr;
      out_uncorr_checked_r <= (cw_uncorr & checked) != '0;
      out_poisoned_r       <= s2_poison_r | hole_poisoned;
      out_corrected_r      <= active_fix != '0;
      out_device_r         <= named_index;
      out_syndrome_r       <= first_syndrome;
    end else begin
      out_uncorr_r         <= '0;
      out_uncorr_checked_r <= 1'b0;
      out_poisoned_r       <= '0;
      out_corrected_r      <= 1'b0;
      out_device_r         <= '0;
      out_syndrome_r       <= '0;
    end
  end

  assign o_valid          = out_valid_r;
  assign o_data           = out_data_r;
  assign o_uncorr         = out_uncorr_r;
  assign o_uncorr_checked = out_uncorr_checked_r;
  assign o_poisoned       = out_poisoned_r;
  assign o_corrected      = out_corrected_r;
  assign o_device         = out_device_r;
  assign o_syndrome       = out_syndrome_r;
  assign o_meta           = out_meta_r;

  assign o_valid_nxt = valid_nxt;
  assign o_late_nxt  = late_nxt;
  assign o_meta_nxt  = meta_nxt;

  // ==========================================================================
  // Device counters and failure
  // ==========================================================================

  // A limit of zero never marks a device failed
  logic [ALL_DEVICES-1:0][  COUNT_W-1:0] count_r;
  logic [ALL_DEVICES-1:0]                failed_r;
  logic                                  ev_failed_r;
  logic [  ALL_DEV_W-1:0]                count_index;
  logic                                  count_en;
  logic [ALL_DEVICES-1:0][  COUNT_W-1:0] count_nxt;
  logic [    COUNT_W-1:0]                count_sel_nxt;
  logic                                  failed_sel;
  logic                                  limit_reached;
  logic                                  newly_failed;
  logic [ALL_DEVICES-1:0]                failed_nxt;
  logic [  RANK_SETS-1:0]                erase_nxt;
  logic [  RANK_SETS-1:0][DEV_IDX_W-1:0] erase_dev_nxt;

  assign count_en    = s3_count_r;
  assign count_index = dev_global(s3_subch_r, s3_rank_r, s3_device_r);

  always_comb begin
    count_nxt = count_r;
    for (int i = 0; i < ALL_DEVICES; i++) begin
      if (count_en && count_index == ALL_DEV_W'(i)) begin
        if (count_r[i] != '1) begin
          count_nxt[i] = count_r[i] + 1'b1;
        end
      end
    end
  end

  // Next count of the corrected device
  always_comb begin
    count_sel_nxt = '0;
    failed_sel    = 1'b0;
    for (int i = 0; i < ALL_DEVICES; i++) begin
      if (count_index == ALL_DEV_W'(i)) begin
        count_sel_nxt = count_nxt[i];
        failed_sel    = failed_r[i];
      end
    end
  end

  // The limit meets one comparator, after the select, so that the
  // configuration input reaches the failure flags through a short path
  assign limit_reached = i_corr_limit != '0 && count_sel_nxt >= i_corr_limit;
  assign newly_failed  = count_en && limit_reached && !failed_sel;

  always_comb begin
    failed_nxt    = failed_r;
    erase_nxt     = erase_r;
    erase_dev_nxt = erase_dev_r;
    for (int i = 0; i < ALL_DEVICES; i++) begin
      if (count_en && limit_reached && count_index == ALL_DEV_W'(i)) begin
        failed_nxt[i] = 1'b1;
      end
    end
    if (newly_failed && !erase_r[{s3_subch_r, s3_rank_r}]) begin
      erase_nxt[{s3_subch_r, s3_rank_r}]     = 1'b1;
      erase_dev_nxt[{s3_subch_r, s3_rank_r}] = s3_device_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r     <= '0;
      failed_r    <= '0;
      erase_r     <= '0;
      erase_dev_r <= '0;
      ev_failed_r <= 1'b0;
    end else begin
      count_r     <= count_nxt;
      failed_r    <= failed_nxt;
      erase_r     <= erase_nxt;
      erase_dev_r <= erase_dev_nxt;
      ev_failed_r <= newly_failed;
    end
  end

  assign o_dev_count     = count_r;
  assign o_failed        = failed_r;
  assign o_ev_dev_failed = ev_failed_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A codeword left good must be a codeword one symbol from what was read,
  // and a hole corrected as poisoned a poisoned codeword
  logic s2_words_ok;

  always_comb begin
    s2_words_ok = 1'b1;
    for (int j = 0; j < CODEWORDS; j++) begin
      ck_word_t word;
      gf_t      s0;
      gf_t      s1;
      word = ck_extract(s2_data_r, s2_user_r, j);
      if (apply[j]) begin
        for (int k = 0; k < DEVICES; k++) begin
          if (apply_at[j][k]) begin
            word[k] = word[k] ^ s2_s0_r[j];
          end
        end
      end
      s0 = ck_s0(word);
      s1 = ck_s1(word);
      if (!cw_uncorr[j] && !s2_poison_r[j] && !hole_poisoned[j] && (s0 != '0 || s1 != '0)) begin
        s2_words_ok = 1'b0;
      end
      if (hole_poisoned[j] && (s0 != '0 || s1 != POISON_S1)) begin
        s2_words_ok = 1'b0;
      end
      if ($countones(s2_where_r[j]) > 1) begin
        s2_words_ok = 1'b0;
      end
      if ($countones(s2_where_poisoned_r[j]) > 1) begin
        s2_words_ok = 1'b0;
      end
      if ((s2_where_r[j] & s2_where_poisoned_r[j]) != '0) begin
        s2_words_ok = 1'b0;
      end
    end
  end

  a_corrected_is_codeword :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_words_ok);

  // Device check on sets. Every corrected codeword holds the named device in
  // its set, a live one names it alone, and only a hole is corrected as
  // poisoned.
  logic s2_sets_ok;

  always_comb begin
    s2_sets_ok = $onehot0(named);
    for (int j = 0; j < CODEWORDS; j++) begin
      if (active_fix[j] && (allowed[j] & named) == '0) begin
        s2_sets_ok = 1'b0;
      end
      if (active_fix[j] && !hole_checked[j] && s2_where_r[j] != named) begin
        s2_sets_ok = 1'b0;
      end
      if (hole_poisoned[j] && !hole_checked[j]) begin
        s2_sets_ok = 1'b0;
      end
    end
  end

  a_device_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_sets_ok);

  // An empty intersection corrects nothing and fails every checked codeword
  // that is not poisoned
  a_empty_set_uncorrectable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && mismatch |-> active_fix == '0 && (cw_uncorr | s2_poison_r | s2_ignore_r) == '1);

  // Normal mode: a correction names the lowest device consistent with every
  // checked codeword
  a_lowest_common :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_erase_r && active_fix != '0 |-> named == lowest && (common & named) != '0);

  // Holes never widen erasure mode
  a_erase_no_hole_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_erase_r |-> hole_poisoned == '0 && s2_where_poisoned_r == '0);

  // Live rule, stated again from the located sets of normal mode: a hole
  // with errors is left out (1) when no live codeword has errors, (2) when
  // its set is empty, (3) with two or more live codewords when its set
  // misses their intersection, (4) with one live codeword when its set
  // misses that codeword's set and another hole with errors meets it
  logic [CODEWORDS-1:0] s2_live_exp;
  logic [CODEWORDS-1:0] s2_hole_err_exp;
  logic [CODEWORDS-1:0] s2_live_err_exp;
  logic [  DEVICES-1:0] s2_common_exp;
  logic [CODEWORDS-1:0] s2_left_exp;

  always_comb begin
    s2_live_exp     = ~(s2_ignore_r | s2_hole_r);
    s2_hole_err_exp = s2_hole_r & ~s2_ignore_r & ~s2_clean_r & ~s2_poison_r;
    s2_live_err_exp = s2_live_exp & ~s2_clean_r & ~s2_poison_r;
    s2_common_exp   = '1;
    for (int j = 0; j < CODEWORDS; j++) begin
      if (s2_live_err_exp[j]) begin
        s2_common_exp &= s2_where_r[j];
      end
    end
    for (int j = 0; j < CODEWORDS; j++) begin
      logic [DEVICES-1:0] set_j;
      logic               rule_1;
      logic               rule_2;
      logic               rule_3;
      logic               rule_4;
      set_j  = s2_where_r[j] | s2_where_poisoned_r[j];
      rule_1 = s2_live_err_exp == '0;
      rule_2 = set_j == '0;
      rule_3 = $countones(s2_live_exp) >= 2 && (set_j & s2_common_exp) == '0;
      rule_4 = 1'b0;
      if ($countones(s2_live_exp) == 1 && (set_j & s2_common_exp) == '0) begin
        for (int i = 0; i < CODEWORDS; i++) begin
          if (i != j && s2_hole_err_exp[i]
              && ((s2_where_r[i] | s2_where_poisoned_r[i]) & s2_common_exp) != '0) begin
            rule_4 = 1'b1;
          end
        end
      end
      s2_left_exp[j] = !s2_erase_r && s2_hole_err_exp[j] && (rule_1 || rule_2 || rule_3 || rule_4);
    end
  end

  a_live_left_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> s2_left_r == s2_left_exp);

  // Normal mode: a correction names the device of a live codeword with
  // errors, so errors in holes alone correct and count nothing
  logic s2_live_named;

  always_comb begin
    s2_live_named = 1'b0;
    for (int j = 0; j < CODEWORDS; j++) begin
      if (s2_live_err_exp[j] && s2_where_r[j] == named) begin
        s2_live_named = 1'b1;
      end
    end
  end

  a_live_names_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_erase_r && active_fix != '0 |-> s2_live_named && $onehot(named));

  // A hole left out is never corrected, never poisoned, always
  // uncorrectable and never named in the syndrome field
  a_left_uncorrectable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_left_r & (active_fix | apply | hole_poisoned | reported)) == '0
                   && (s2_left_r & ~cw_uncorr) == '0);

  // Live codewords are never left out
  a_left_holes_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> (s2_left_r & ~(s2_hole_r & ~s2_ignore_r)) == '0);

  a_uncorr_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_uncorr_checked |-> o_uncorr != '0);

  a_count_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_count_r == out_corrected_r);

  // The output registers hold what the stages hold
  a_out_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == (s3_valid_r || s1_exit));

  a_out_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> o_device == s3_device_r);

  a_device_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && o_corrected |-> o_device < DEV_IDX_W'(DEVICES));

  a_no_uncorr_when_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_exit |-> !s3_valid_r);

  a_in_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_ready);

  a_erase_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (erase_r[0] -> failed_r[dev_global(
      1'b0, 1'b0, erase_dev_r[0]
  )]) && (erase_r[1] -> failed_r[dev_global(
      1'b0, 1'b1, erase_dev_r[1]
  )]) && (erase_r[2] -> failed_r[dev_global(
      1'b1, 1'b0, erase_dev_r[2]
  )]) && (erase_r[3] -> failed_r[dev_global(
      1'b1, 1'b1, erase_dev_r[3]
  )]));

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_uncorr, o_uncorr_checked, o_poisoned, o_corrected, o_device}
  ));
`endif

endmodule
