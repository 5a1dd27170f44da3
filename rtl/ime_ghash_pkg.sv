// GF(2^128) arithmetic of GHASH in the bit order of the GCM standard.
package ime_ghash_pkg;

  import ime_pkg::*;

  localparam int POLY_W = BLOCK_W;
  localparam int WIDE_W = 2 * BLOCK_W - 1;
  localparam int FOLDS = WIDE_W - POLY_W;

  typedef logic [POLY_W-1:0] poly_t;  // bit i is the coefficient of x^i
  typedef logic [WIDE_W-1:0] wide_poly_t;  // product before reduction

  // x^128 = x^7 + x^2 + x + 1
  localparam poly_t REDUCTION = poly_t'(8'h87);

  // BIT ORDER
  // The first bit of a GCM block is bit 7 of byte 0, and it is the x^0 coefficient. The map
  // reverses the bits of each byte, so it is its own inverse.
  function automatic poly_t gcm_order(input block_t value);
    poly_t result;
    for (int i = 0; i < POLY_W; i++) result[i] = value[8*(i/8)+7-(i%8)];
    return result;
  endfunction

  function automatic poly_t times_x(input poly_t value);
    return {value[POLY_W-2:0], 1'b0} ^ (value[POLY_W-1] ? REDUCTION : '0);
  endfunction

  // CONSTANT TABLES
  // Only the low seven bits of a row number are used.
  /* verilator lint_off UNUSEDSIGNAL */
  // Row k of the reduction has bit j set when product bit 128 + j folds onto result bit k,
  // which is bit k of x^(128+j) mod P.
  function automatic logic [FOLDS-1:0] fold_row(input int k);
    logic  [FOLDS-1:0] row;
    poly_t             power;
    power = REDUCTION;
    for (int j = 0; j < FOLDS; j++) begin
      row[j] = power[k];
      power  = times_x(power);
    end
    return row;
  endfunction

  // Row k of the map a -> a^exponent (exponent a power of two), whose column i is
  // x^(exponent i) mod P
  function automatic poly_t power_row(input int exponent, input int k);
    poly_t row;
    poly_t power;
    power = poly_t'(1);
    for (int i = 0; i < POLY_W; i++) begin
      row[i] = power[k];
      for (int step = 0; step < exponent; step++) power = times_x(power);
    end
    return row;
  endfunction

  // Row k of the map a -> a c for a constant block c, whose column i is c x^i mod P
  function automatic poly_t product_row(input block_t constant, input int k);
    poly_t row;
    poly_t power;
    power = gcm_order(constant);
    for (int i = 0; i < POLY_W; i++) begin
      row[i] = power[k];
      power  = times_x(power);
    end
    return row;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
