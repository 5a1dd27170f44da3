// AES arithmetic: GF(2^8), composite-field S-box, round functions and key schedule steps.
package ime_aes_pkg;

  import ime_pkg::*;

  typedef logic [7:0] byte_t;
  typedef logic [3:0] nibble_t;
  typedef logic [31:0] word_t;

  // COMPOSITE FIELD CONSTANTS
  // GF((2^4)^2) uses x^4 + x + 1 for GF(2^4) and y^2 + y + LAMBDA above it. An 8x8 bit
  // matrix holds output bit i as the input mask in byte i. The affine map of the S-box is
  // merged with the basis change on the way out, and its inverse with the way in.
  localparam nibble_t GF16_LAMBDA = 4'h8;
  localparam logic [63:0] TO_COMPOSITE = 64'ha0acd27018fc04a1;
  localparam logic [63:0] FROM_COMPOSITE = 64'hd48e54cac202b081;
  localparam logic [63:0] SBOX_OUT_MAP = 64'h06d0ee3b25693f45;
  localparam byte_t SBOX_OUT_CONST = 8'h63;
  localparam logic [63:0] INV_SBOX_IN_MAP = 64'hc67178f76f129262;
  localparam byte_t INV_SBOX_IN_CONST = 8'h47;

  // GF(2^8) OVER m(x) = x^8 + x^4 + x^3 + x + 1
  function automatic byte_t xtime(input byte_t a);
    return {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic byte_t gf_mul(input byte_t a, input byte_t b);
    byte_t product;
    byte_t power;
    product = '0;
    power   = a;
    for (int i = 0; i < 8; i++) begin
      if (b[i]) product = product ^ power;
      power = xtime(power);
    end
    return product;
  endfunction

  function automatic byte_t map8(input logic [63:0] rows, input byte_t x);
    byte_t y;
    for (int i = 0; i < 8; i++) y[i] = ^(rows[8*i+:8] & x);
    return y;
  endfunction

  // GF(2^4) OVER x^4 + x + 1
  function automatic nibble_t gf16_mul(input nibble_t a, input nibble_t b);
    logic [6:0] wide;
    wide = '0;
    for (int i = 0; i < 4; i++) if (b[i]) wide = wide ^ (7'(a) << i);
    return wide[3:0] ^ {wide[6:4], 1'b0} ^ {1'b0, wide[6:4]};
  endfunction

  function automatic nibble_t gf16_square(input nibble_t a);
    return {a[3], a[1] ^ a[3], a[2], a[0] ^ a[2]};
  endfunction

  // a^14 = a^-1, zero maps to zero
  function automatic nibble_t gf16_inv(input nibble_t a);
    nibble_t a2;
    nibble_t a4;
    nibble_t a8;
    a2 = gf16_square(a);
    a4 = gf16_square(a2);
    a8 = gf16_square(a4);
    return gf16_mul(gf16_mul(a2, a4), a8);
  endfunction

  // INVERSE IN GF((2^4)^2), HIGH NIBBLE IS THE y COEFFICIENT
  function automatic byte_t gf_inv_composite(input byte_t a);
    nibble_t high;
    nibble_t low;
    nibble_t norm;
    nibble_t norm_inv;
    high = a[7:4];
    low = a[3:0];
    norm = gf16_mul(gf16_square(high), GF16_LAMBDA) ^ gf16_mul(high, low) ^ gf16_square(low);
    norm_inv = gf16_inv(norm);
    return {gf16_mul(high, norm_inv), gf16_mul(high ^ low, norm_inv)};
  endfunction

  function automatic byte_t gf_inv(input byte_t a);
    return map8(FROM_COMPOSITE, gf_inv_composite(map8(TO_COMPOSITE, a)));
  endfunction

  // S-BOX AND INVERSE
  function automatic byte_t sbox(input byte_t a);
    return map8(SBOX_OUT_MAP, gf_inv_composite(map8(TO_COMPOSITE, a))) ^ SBOX_OUT_CONST;
  endfunction

  function automatic byte_t inv_sbox(input byte_t a);
    return map8(FROM_COMPOSITE, gf_inv_composite(map8(INV_SBOX_IN_MAP, a) ^ INV_SBOX_IN_CONST));
  endfunction

  // BYTE-WISE TRANSFORMS
  function automatic block_t sub_bytes(input block_t state);
    block_t result;
    for (int k = 0; k < 16; k++) result[8*k+:8] = sbox(state[8*k+:8]);
    return result;
  endfunction

  function automatic block_t inv_sub_bytes(input block_t state);
    block_t result;
    for (int k = 0; k < 16; k++) result[8*k+:8] = inv_sbox(state[8*k+:8]);
    return result;
  endfunction

  // Byte k sits in row k % 4 and column k / 4
  function automatic block_t shift_rows(input block_t state);
    block_t result;
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) result[8*(r+4*c)+:8] = state[8*(r+4*((c+r)%4))+:8];
    end
    return result;
  endfunction

  function automatic block_t inv_shift_rows(input block_t state);
    block_t result;
    for (int c = 0; c < 4; c++) begin
      for (int r = 0; r < 4; r++) result[8*(r+4*((c+r)%4))+:8] = state[8*(r+4*c)+:8];
    end
    return result;
  endfunction

  // MIXCOLUMN WITH c(x) AND ITS INVERSE WITH d(x)
  function automatic word_t mix_column(input word_t column);
    word_t result;
    byte_t a[4];
    for (int r = 0; r < 4; r++) a[r] = column[8*r+:8];
    for (int r = 0; r < 4; r++) begin
      result[8*r+:8] = xtime(a[r]) ^ xtime(a[(r+1)%4]) ^ a[(r+1)%4] ^ a[(r+2)%4] ^ a[(r+3)%4];
    end
    return result;
  endfunction

  // d(x) = 0B x^3 + 0D x^2 + 09 x + 0E
  function automatic word_t inv_mix_column(input word_t column);
    word_t result;
    byte_t a[4];
    byte_t a2[4];
    byte_t a4[4];
    byte_t a8[4];
    for (int r = 0; r < 4; r++) begin
      a[r]  = column[8*r+:8];
      a2[r] = xtime(a[r]);
      a4[r] = xtime(a2[r]);
      a8[r] = xtime(a4[r]);
    end
    for (int r = 0; r < 4; r++) begin
      result[8*r+:8] = (a8[r] ^ a4[r] ^ a2[r])
          ^ (a8[(r+1)%4] ^ a2[(r+1)%4] ^ a[(r+1)%4])
          ^ (a8[(r+2)%4] ^ a4[(r+2)%4] ^ a[(r+2)%4])
          ^ (a8[(r+3)%4] ^ a[(r+3)%4]);
    end
    return result;
  endfunction

  function automatic block_t mix_columns(input block_t state);
    block_t result;
    for (int c = 0; c < 4; c++) result[32*c+:32] = mix_column(state[32*c+:32]);
    return result;
  endfunction

  function automatic block_t inv_mix_columns(input block_t state);
    block_t result;
    for (int c = 0; c < 4; c++) result[32*c+:32] = inv_mix_column(state[32*c+:32]);
    return result;
  endfunction

  // ROUNDS
  function automatic block_t enc_round(input block_t state, input block_t round_key);
    return mix_columns(shift_rows(sub_bytes(state))) ^ round_key;
  endfunction

  function automatic block_t enc_final_round(input block_t state, input block_t round_key);
    return shift_rows(sub_bytes(state)) ^ round_key;
  endfunction

  // An inverse round takes two pipeline stages: dec_round_sub, then dec_round_mix. The
  // last round ends with a bare key addition instead of dec_round_mix.
  function automatic block_t dec_round_sub(input block_t state);
    return inv_sub_bytes(inv_shift_rows(state));
  endfunction

  function automatic block_t dec_round_mix(input block_t state, input block_t round_key);
    return inv_mix_columns(state ^ round_key);
  endfunction

  // Nr = max(Nk, Nb) + 6 with Nb = 4
  function automatic logic [3:0] num_rounds(input logic xts256);
    return xts256 ? 4'd14 : 4'd10;
  endfunction

  // KEY SCHEDULE
  function automatic word_t sub_word(input word_t w);
    word_t result;
    for (int k = 0; k < 4; k++) result[8*k+:8] = sbox(w[8*k+:8]);
    return result;
  endfunction

  function automatic word_t rot_word(input word_t w);
    return {w[7:0], w[31:8]};
  endfunction

  // Counted from 1 as in FIPS-197, so rcon(1) is 01 and rcon(10) is 36
  function automatic byte_t rcon(input logic [3:0] i);
    byte_t value;
    value = 8'h01;
    for (int k = 2; k <= 10; k++) if (i >= 4'(k)) value = xtime(value);
    return value;
  endfunction

  // Next four schedule words. The window holds the last Nk words, oldest in word 0. With
  // Nk = 4 only words 0..3 are used and words 4..7 come back zero. rotate_step selects
  // RotWord and Rcon for the first new word (always set for Nk = 4), else SubWord alone.
  function automatic key_t key_forward_step(input key_t window, input logic xts256,
                                            input logic rotate_step, input byte_t round_const);
    word_t old_words[8];
    word_t new_words[4];
    word_t temp;
    key_t  result;
    for (int j = 0; j < 8; j++) old_words[j] = window[32*j+:32];
    temp = xts256 ? old_words[7] : old_words[3];
    temp = rotate_step ? (sub_word(rot_word(temp)) ^ {24'h0, round_const}) : sub_word(temp);
    new_words[0] = old_words[0] ^ temp;
    for (int j = 1; j < 4; j++) new_words[j] = old_words[j] ^ new_words[j-1];
    if (xts256) result = {new_words[3], new_words[2], new_words[1], new_words[0], window[255:128]};
    else result = {128'h0, new_words[3], new_words[2], new_words[1], new_words[0]};
    return result;
  endfunction

  // Previous four schedule words, the inverse of key_forward_step. For Nk = 4, rotate_step
  // is always set and round_const is Rcon of the window's first word index over Nk. For
  // Nk = 8 the new first word is the only one that passes the S-box, so the chain is one
  // XOR deep.
  function automatic key_t key_reverse_step(input key_t window, input logic xts256,
                                            input logic rotate_step, input byte_t round_const);
    word_t old_words[8];
    word_t new_words[4];
    word_t temp;
    key_t  result;
    for (int j = 0; j < 8; j++) old_words[j] = window[32*j+:32];
    if (xts256) begin
      for (int j = 1; j < 4; j++) new_words[j] = old_words[j+4] ^ old_words[j+3];
      temp = old_words[3];
    end else begin
      for (int j = 1; j < 4; j++) new_words[j] = old_words[j] ^ old_words[j-1];
      temp = new_words[3];
    end
    temp = rotate_step ? (sub_word(rot_word(temp)) ^ {24'h0, round_const}) : sub_word(temp);
    new_words[0] = (xts256 ? old_words[4] : old_words[0]) ^ temp;
    if (xts256) result = {window[127:0], new_words[3], new_words[2], new_words[1], new_words[0]};
    else result = {128'h0, new_words[3], new_words[2], new_words[1], new_words[0]};
    return result;
  endfunction

  // XTS
  // Multiply by alpha in GF(2^128), little-endian as in IEEE Std 1619
  function automatic block_t xts_double(input block_t tweak);
    return {tweak[126:0], 1'b0} ^ {120'h0, tweak[127] ? 8'h87 : 8'h00};
  endfunction

endpackage
