// One GF(2^128) multiply of GHASH, AND array, XOR trees and reduction.
module ime_ghash_mul
  import ime_pkg::*;
  import ime_ghash_pkg::*;
(
    input  block_t i_a,
    input  block_t i_b,
    output block_t o_product
);

  poly_t      a;
  poly_t      b_reversed;
  wide_poly_t product;
  poly_t      reduced;

  assign a = gcm_order(i_a);
  assign b_reversed = {<<{gcm_order(i_b)}};

  // CARRY-LESS PRODUCT
  // Bit k is the XOR of a[i] b[k-i], and b[k-i] is b_reversed[127-k+i], so each bit is one AND
  // of two slices and one XOR tree.
  for (genvar k = 0; k < WIDE_W; k++) begin : g_column
    localparam int LOW = (k < POLY_W) ? 0 : k - POLY_W + 1;
    localparam int HIGH = (k < POLY_W) ? k : POLY_W - 1;
    localparam int OFFSET = POLY_W - 1 - k;

    assign product[k] = ^(a[HIGH:LOW] & b_reversed[OFFSET+HIGH:OFFSET+LOW]);
  end

  // REDUCTION
  for (genvar k = 0; k < POLY_W; k++) begin : g_fold
    localparam logic [FOLDS-1:0] ROW = fold_row(k);

    assign reduced[k] = product[k] ^ (^(product[WIDE_W-1:POLY_W] & ROW));
  end

  assign o_product = gcm_order(reduced);

endmodule
