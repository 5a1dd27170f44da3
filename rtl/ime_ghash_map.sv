// Fixed GF(2)-linear map of a GHASH block as an XOR network: a power of two or a constant factor.
module ime_ghash_map
  import ime_pkg::*;
  import ime_ghash_pkg::*;
#(
    parameter int     EXPONENT = 1,  // a -> a^EXPONENT when FACTOR is 0
    parameter block_t FACTOR   = '0  // a -> a FACTOR otherwise
) (
    input  block_t i_value,
    output block_t o_value
);

  poly_t value;
  poly_t result;

  assign value = gcm_order(i_value);

  for (genvar k = 0; k < POLY_W; k++) begin : g_bit
    localparam poly_t ROW = (FACTOR != '0) ? product_row(FACTOR, k) : power_row(EXPONENT, k);

    assign result[k] = ^(value & ROW);
  end

  assign o_value = gcm_order(result);

endmodule
