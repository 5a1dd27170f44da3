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
  poly_t      b;
  wide_poly_t product;

  assign a = gcm_order(i_a);
  assign b = gcm_order(i_b);

  // CARRY-LESS PRODUCT
  // Bit k collects every a[i] b[k-i] in one XOR, which the mapper builds as a balanced tree.
  for (genvar k = 0; k < WIDE_W; k++) begin : g_column
    localparam int LOW = (k < POLY_W) ? 0 : k - POLY_W + 1;
    localparam int HIGH = (k < POLY_W) ? k : POLY_W - 1;

    logic [HIGH-LOW:0] terms;

    for (genvar i = LOW; i <= HIGH; i++) begin : g_term
      assign terms[i-LOW] = a[i] & b[k-i];
    end
    assign product[k] = ^terms;
  end

  // REDUCTION
  assign o_product = gcm_order(reduce(product));

endmodule
