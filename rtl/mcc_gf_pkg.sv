// ============================================================================
// mcc_gf_pkg.sv : GF(2^8) arithmetic and chipkill symbol layout
// ============================================================================

package mcc_gf_pkg;

  import mcc_pkg::*;

  typedef logic [7:0] gf_t;
  typedef gf_t [DEVICES-1:0] ck_word_t;  // symbol k at [k]

  localparam int BEATS = 16;
  localparam int BEAT_BITS = DS_DATA_W / BEATS;  // 32
  localparam int USER_BEAT = DS_USER_W / BEATS;  // 8

  // ==========================================================================
  // Field arithmetic
  // ==========================================================================

  function automatic gf_t gf_xtime(input gf_t a);
    gf_xtime = {a[6:0], 1'b0} ^ (a[7] ? GF_POLY[7:0] : 8'h00);
  endfunction

  // With a constant operand b this folds to an XOR network
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t acc;
    gf_t term;
    acc  = '0;
    term = b;
    for (int i = 0; i < 8; i++) begin
      if (a[i]) begin
        acc ^= term;
      end
      term = gf_xtime(term);
    end
    gf_mul = acc;
  endfunction

  function automatic gf_t gf_alpha_pow(input int n);
    gf_t acc;
    acc = 8'h01;
    for (int i = 0; i < n; i++) begin
      acc = gf_xtime(acc);
    end
    gf_alpha_pow = acc;
  endfunction

  // a^254 is the inverse of a non-zero a
  function automatic gf_t gf_inv(input gf_t a);
    gf_t acc;
    acc = 8'h01;
    for (int i = 0; i < 254; i++) begin
      acc = gf_mul(acc, a);
    end
    gf_inv = acc;
  endfunction

  // ==========================================================================
  // Code constants
  // ==========================================================================

  // Locator of codeword position k (x^(9-k))
  function automatic gf_t ck_locator(input int k);
    ck_locator = gf_alpha_pow(DEVICES - 1 - k);
  endfunction

  // Check symbols as linear forms of the data symbols:
  // c8 = sum d_k (1 + X_k) / (1 + a), c9 = sum d_k (a + X_k) / (1 + a)
  function automatic gf_t ck_coef_check0(input int k);
    ck_coef_check0 = gf_mul(8'h01 ^ ck_locator(k), gf_inv(8'h03));
  endfunction

  function automatic gf_t ck_coef_check1(input int k);
    ck_coef_check1 = gf_mul(8'h02 ^ ck_locator(k), gf_inv(8'h03));
  endfunction

  // S1 of a poisoned codeword: E (a^1 + a^0)
  localparam gf_t POISON_S1 = 8'hEE;

  // ==========================================================================
  // Constant multipliers as XOR masks
  // ==========================================================================

  typedef logic [7:0][7:0] gf_matrix_t;  // row b selects the input bits of output bit b

  function automatic gf_matrix_t gf_matrix(input gf_t c);
    gf_t column;
    for (int i = 0; i < 8; i++) begin
      column = gf_mul(gf_t'(1 << i), c);
      for (int b = 0; b < 8; b++) begin
        gf_matrix[b][i] = column[b];
      end
    end
  endfunction

  function automatic gf_t gf_apply(input gf_t a, input gf_matrix_t m);
    for (int b = 0; b < 8; b++) begin
      gf_apply[b] = ^(a & m[b]);
    end
  endfunction

  typedef gf_matrix_t [DEVICES-1:0] ck_locators_t;

  function automatic ck_locators_t ck_locator_matrices();
    for (int k = 0; k < DEVICES; k++) begin
      ck_locator_matrices[k] = gf_matrix(ck_locator(k));
    end
  endfunction

  localparam ck_locators_t CK_LOCATOR_M = ck_locator_matrices();

  typedef gf_matrix_t [DATA_DEVICES-1:0] ck_check_t;

  function automatic ck_check_t ck_check_matrices(input int check);
    for (int k = 0; k < DATA_DEVICES; k++) begin
      ck_check_matrices[k] = gf_matrix(check == 0 ? ck_coef_check0(k) : ck_coef_check1(k));
    end
  endfunction

  localparam ck_check_t CK_CHECK0_M = ck_check_matrices(0);
  localparam ck_check_t CK_CHECK1_M = ck_check_matrices(1);

  function automatic gf_t ck_s0(input ck_word_t word);
    ck_s0 = '0;
    for (int k = 0; k < DEVICES; k++) begin
      ck_s0 ^= word[k];
    end
  endfunction

  function automatic gf_t ck_s1(input ck_word_t word);
    ck_s1 = '0;
    for (int k = 0; k < DEVICES; k++) begin
      ck_s1 ^= gf_apply(word[k], CK_LOCATOR_M[k]);
    end
  endfunction

  // ==========================================================================
  // Burst layout
  // ==========================================================================

  // Codeword j takes beats 2j (low nibble) and 2j+1 (high nibble) of every device
  function automatic ck_word_t ck_extract(input logic [DS_DATA_W-1:0] data,
                                          input logic [DS_USER_W-1:0] user, input int j);
    for (int d = 0; d < DATA_DEVICES; d++) begin
      ck_extract[d] = {data[BEAT_BITS*(2*j+1)+4*d+:4], data[BEAT_BITS*(2*j)+4*d+:4]};
    end
    for (int e = 0; e < ECC_DEVICES; e++) begin
      ck_extract[DATA_DEVICES+e] = {user[USER_BEAT*(2*j+1)+4*e+:4], user[USER_BEAT*(2*j)+4*e+:4]};
    end
  endfunction

  function automatic logic [2*BEAT_BITS-1:0] ck_data_bits(input ck_word_t word);
    logic [2*BEAT_BITS-1:0] bits;
    for (int d = 0; d < DATA_DEVICES; d++) begin
      bits[4*d+:4]           = word[d][3:0];
      bits[BEAT_BITS+4*d+:4] = word[d][7:4];
    end
    ck_data_bits = bits;
  endfunction

  function automatic logic [2*USER_BEAT-1:0] ck_user_bits(input ck_word_t word);
    logic [2*USER_BEAT-1:0] bits;
    for (int e = 0; e < ECC_DEVICES; e++) begin
      bits[4*e+:4]           = word[DATA_DEVICES+e][3:0];
      bits[USER_BEAT+4*e+:4] = word[DATA_DEVICES+e][7:4];
    end
    ck_user_bits = bits;
  endfunction

endpackage
