package rpe_sha256_pkg;

  localparam int WORD_W = 32;
  localparam int BYTE_W = 8;
  localparam int BLOCK_WORDS = 16;
  localparam int BLOCK_IDX_W = 4;
  localparam int HASH_WORDS = 8;
  localparam int ROUNDS = 64;
  localparam int ROUND_W = 6;

  // message length in words, so the upper length word is always zero
  localparam int COUNT_W = 27;
  localparam int LENGTH_W = 2 * WORD_W;

  // padding words of FIPS 180-4 section 5.1.1
  localparam logic [WORD_W-1:0] MARK_WORD = 32'h8000_0000;
  localparam int LENGTH_HIGH_POS = BLOCK_WORDS - 2;
  localparam int LENGTH_LOW_POS = BLOCK_WORDS - 1;

  // FIPS 180-4 sections 4.2.2 and 5.3.3, printed by dv/unit/digest/sha256_constants.py
  localparam logic [WORD_W-1:0] ROUND_K[ROUNDS] = '{
      32'h428a_2f98,
      32'h7137_4491,
      32'hb5c0_fbcf,
      32'he9b5_dba5,
      32'h3956_c25b,
      32'h59f1_11f1,
      32'h923f_82a4,
      32'hab1c_5ed5,
      32'hd807_aa98,
      32'h1283_5b01,
      32'h2431_85be,
      32'h550c_7dc3,
      32'h72be_5d74,
      32'h80de_b1fe,
      32'h9bdc_06a7,
      32'hc19b_f174,
      32'he49b_69c1,
      32'hefbe_4786,
      32'h0fc1_9dc6,
      32'h240c_a1cc,
      32'h2de9_2c6f,
      32'h4a74_84aa,
      32'h5cb0_a9dc,
      32'h76f9_88da,
      32'h983e_5152,
      32'ha831_c66d,
      32'hb003_27c8,
      32'hbf59_7fc7,
      32'hc6e0_0bf3,
      32'hd5a7_9147,
      32'h06ca_6351,
      32'h1429_2967,
      32'h27b7_0a85,
      32'h2e1b_2138,
      32'h4d2c_6dfc,
      32'h5338_0d13,
      32'h650a_7354,
      32'h766a_0abb,
      32'h81c2_c92e,
      32'h9272_2c85,
      32'ha2bf_e8a1,
      32'ha81a_664b,
      32'hc24b_8b70,
      32'hc76c_51a3,
      32'hd192_e819,
      32'hd699_0624,
      32'hf40e_3585,
      32'h106a_a070,
      32'h19a4_c116,
      32'h1e37_6c08,
      32'h2748_774c,
      32'h34b0_bcb5,
      32'h391c_0cb3,
      32'h4ed8_aa4a,
      32'h5b9c_ca4f,
      32'h682e_6ff3,
      32'h748f_82ee,
      32'h78a5_636f,
      32'h84c8_7814,
      32'h8cc7_0208,
      32'h90be_fffa,
      32'ha450_6ceb,
      32'hbef9_a3f7,
      32'hc671_78f2
  };
  localparam logic [WORD_W-1:0] HASH_INIT[HASH_WORDS] = '{
      32'h6a09_e667,
      32'hbb67_ae85,
      32'h3c6e_f372,
      32'ha54f_f53a,
      32'h510e_527f,
      32'h9b05_688c,
      32'h1f83_d9ab,
      32'h5be0_cd19
  };

  typedef struct packed {
    logic [WORD_W-1:0] sum;
    logic [WORD_W-1:0] carry;
  } csa_t;

  // three operands to two, with no carry chain
  function automatic csa_t csa(logic [WORD_W-1:0] x, logic [WORD_W-1:0] y, logic [WORD_W-1:0] z);
    csa_t result;
    result.sum   = x ^ y ^ z;
    result.carry = ((x & y) | (x & z) | (y & z)) << 1;
    return result;
  endfunction

  function automatic logic [WORD_W-1:0] big_sigma0(logic [WORD_W-1:0] x);
    return {x[1:0], x[31:2]} ^ {x[12:0], x[31:13]} ^ {x[21:0], x[31:22]};
  endfunction

  function automatic logic [WORD_W-1:0] big_sigma1(logic [WORD_W-1:0] x);
    return {x[5:0], x[31:6]} ^ {x[10:0], x[31:11]} ^ {x[24:0], x[31:25]};
  endfunction

  function automatic logic [WORD_W-1:0] small_sigma0(logic [WORD_W-1:0] x);
    return {x[6:0], x[31:7]} ^ {x[17:0], x[31:18]} ^ {3'b000, x[31:3]};
  endfunction

  function automatic logic [WORD_W-1:0] small_sigma1(logic [WORD_W-1:0] x);
    return {x[16:0], x[31:17]} ^ {x[18:0], x[31:19]} ^ {10'd0, x[31:10]};
  endfunction

  function automatic logic [WORD_W-1:0] byte_swap(logic [WORD_W-1:0] x);
    return {x[7:0], x[15:8], x[23:16], x[31:24]};
  endfunction

endpackage
