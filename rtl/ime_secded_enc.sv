// SECDED (72,64) encoder, check bits above the data.
module ime_secded_enc
  import ime_secded_pkg::*;
(
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  assign o_code = {check_bits(i_data), i_data};

endmodule
