// GF(2^128) arithmetic of GHASH in the bit order of the GCM standard.
package ime_ghash_pkg;

  import ime_pkg::*;

  localparam int POLY_W = BLOCK_W;
  localparam int WIDE_W = 2 * BLOCK_W - 1;
  localparam int FOLDS = WIDE_W - POLY_W;

  typedef logic [POLY_W-1:0] poly_t;  // bit i is the coefficient of x^i
  typedef logic [WIDE_W-1:0] wide_poly_t;  // product before reduction
  typedef logic [FOLDS-1:0][POLY_W-1:0] fold_table_t;

  // BIT ORDER
  // The first bit of a GCM block is bit 7 of byte 0, and it is the x^0 coefficient. The map
  // reverses the bits of each byte, so it is its own inverse.
  function automatic poly_t gcm_order(input block_t value);
    poly_t result;
    for (int i = 0; i < POLY_W; i++) result[i] = value[8*(i/8)+7-(i%8)];
    return result;
  endfunction

  // REDUCTION MODULO x^128 + x^7 + x^2 + x + 1
  // Entry j is x^(128+j) mod P, so product bit 128 + j folds onto the set bits of entry j.
  function automatic fold_table_t fold_table();
    fold_table_t table_value;
    poly_t       power;
    power = poly_t'(8'h87);
    for (int j = 0; j < FOLDS; j++) begin
      table_value[j] = power;
      power = {power[POLY_W-2:0], 1'b0} ^ (power[POLY_W-1] ? poly_t'(8'h87) : '0);
    end
    return table_value;
  endfunction

  localparam fold_table_t FOLD = fold_table();

  // Each result bit is one XOR over the folded product bits, so the tree stays shallow.
  function automatic poly_t reduce(input wide_poly_t product);
    poly_t             result;
    logic  [FOLDS-1:0] folded;
    for (int k = 0; k < POLY_W; k++) begin
      for (int j = 0; j < FOLDS; j++) folded[j] = product[POLY_W+j] & FOLD[j][k];
      result[k] = product[k] ^ (^folded);
    end
    return result;
  endfunction

  // LINEAR MAPS
  function automatic block_t ghash_square(input block_t value);
    poly_t      a;
    wide_poly_t spread;
    a = gcm_order(value);
    spread = '0;
    for (int i = 0; i < POLY_W; i++) spread[2*i] = a[i];
    return gcm_order(reduce(spread));
  endfunction

  // Product with a constant block, an XOR network of the variable operand
  function automatic block_t ghash_times_const(input block_t value, input block_t constant);
    poly_t      a;
    poly_t      c;
    wide_poly_t product;
    a = gcm_order(value);
    c = gcm_order(constant);
    product = '0;
    for (int i = 0; i < POLY_W; i++) begin
      if (c[i]) product = product ^ (wide_poly_t'(a) << i);
    end
    return gcm_order(reduce(product));
  endfunction

endpackage
