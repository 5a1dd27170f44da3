// SECDED (72,64) decoder: corrects one bit, flags two.
module ime_secded_dec
  import ime_secded_pkg::*;
(
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_ce,    // single-bit error corrected
    output logic              o_ue     // uncorrectable error
);

  logic   [DATA_W-1:0] data;
  check_t              syndrome;
  logic   [DATA_W-1:0] flip;
  logic                check_bit_error;

  assign data = i_code[DATA_W-1:0];
  assign syndrome = i_code[CODE_W-1:DATA_W] ^ check_bits(data);

  // SYNDROME MATCH
  always_comb begin
    for (int i = 0; i < DATA_W; i++) flip[i] = (syndrome == COLUMNS[i]);
  end
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign o_data = data ^ flip;
  assign o_ce = |flip || check_bit_error;
  assign o_ue = (syndrome != '0) && !o_ce;

endmodule
