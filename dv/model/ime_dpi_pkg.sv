package ime_dpi_pkg;

  // GF(2^8) and S-box
  import "DPI-C" function byte dpi_gf_mul(
    input byte a,
    input byte b
  );
  import "DPI-C" function byte dpi_xtime(input byte a);
  import "DPI-C" function byte dpi_sbox(input byte a);
  import "DPI-C" function byte dpi_inv_sbox(input byte a);

  // AES block, key byte b on key[8b+7:8b], Nk of 4 or 8
  import "DPI-C" function void dpi_aes_encrypt(
    input bit [255:0] key,
    input int nk,
    input bit [127:0] pt,
    output bit [127:0] ct
  );
  import "DPI-C" function void dpi_aes_decrypt(
    input bit [255:0] key,
    input int nk,
    input bit [127:0] ct,
    output bit [127:0] pt
  );
  import "DPI-C" function void dpi_aes_round_key(
    input bit [255:0] key,
    input int nk,
    input int round,
    output bit [127:0] rk
  );

  // XTS line, one 64-byte data unit
  import "DPI-C" function void dpi_xts_encrypt_line(
    input bit [255:0] k1,
    input bit [255:0] k2,
    input int nk,
    input longint unsigned line_index,
    input bit [511:0] pt,
    output bit [511:0] ct
  );
  import "DPI-C" function void dpi_xts_decrypt_line(
    input bit [255:0] k1,
    input bit [255:0] k2,
    input int nk,
    input longint unsigned line_index,
    input bit [511:0] ct,
    output bit [511:0] pt
  );
  import "DPI-C" function void dpi_xts_tweaks(
    input bit [255:0] k2,
    input int nk,
    input longint unsigned line_index,
    output bit [511:0] t
  );

  // OpenSSL cross-check, returns 0 where OpenSSL refuses the keys
  import "DPI-C" function int dpi_ossl_xts_encrypt_line(
    input bit [255:0] k1,
    input bit [255:0] k2,
    input int nk,
    input longint unsigned line_index,
    input bit [511:0] pt,
    output bit [511:0] ct
  );
  import "DPI-C" function int dpi_ossl_xts_decrypt_line(
    input bit [255:0] k1,
    input bit [255:0] k2,
    input int nk,
    input longint unsigned line_index,
    input bit [511:0] ct,
    output bit [511:0] pt
  );

  // Integrity MAC, blocks as GCM bit strings with byte b on bits [8b+7:8b]
  import "DPI-C" function void dpi_ghash_mul(
    input bit [127:0] x,
    input bit [127:0] y,
    output bit [127:0] product
  );
  import "DPI-C" function void dpi_mac_keys(
    input bit [255:0] k1,
    input bit [255:0] k2,
    input int nk,
    output bit [127:0] h,
    output bit [127:0] km
  );
  import "DPI-C" function int dpi_mac_line(
    input bit [127:0] h,
    input bit [127:0] km,
    input longint unsigned line_index,
    input int kid,
    input bit [511:0] ct
  );

endpackage
