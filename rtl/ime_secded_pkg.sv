// Hsiao (72,64) check matrix shared by the SECDED encoder and decoder.
package ime_secded_pkg;

  localparam int DATA_W = 64;
  localparam int CHECK_W = 8;
  localparam int CODE_W = DATA_W + CHECK_W;

  typedef logic [CHECK_W-1:0] check_t;

  // Data column i of the check matrix. The first 56 columns are every
  // weight-3 pattern in order, the last 8 are rotations of 8'h1f, which
  // leaves every check row with 26 data bits.
  function automatic check_t column(int index);
    int count;
    count = 0;
    for (int a = 0; a < CHECK_W; a++) begin
      for (int b = a + 1; b < CHECK_W; b++) begin
        for (int c = b + 1; c < CHECK_W; c++) begin
          if (count == index) return check_t'((1 << a) | (1 << b) | (1 << c));
          count++;
        end
      end
    end
    return check_t'({8'h1f, 8'h1f} >> (CHECK_W - (index - count)));
  endfunction

  typedef check_t matrix_t[DATA_W];

  function automatic matrix_t columns();
    for (int i = 0; i < DATA_W; i++) columns[i] = column(i);
  endfunction

  // The columns are kept as a constant table because calling column() inside check_bits()
  // made Verilator unroll the search at every use, which took most of the key store's build
  localparam matrix_t COLUMNS = columns();

  function automatic check_t check_bits(logic [DATA_W-1:0] data);
    check_t bits;
    bits = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) bits ^= COLUMNS[i];
    end
    return bits;
  endfunction

endpackage
