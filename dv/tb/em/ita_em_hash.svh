// ita_em_hash: the two bucket hashes of the exact-match engine, written for the testbench from
// the specification chapter "Exact-match engine", section "Hash functions", independently of
// the design's package functions.
//
// The chapter defines h_t(key) as the CRC-16 remainder of the 60-bit key {vid, mac} (bit 59
// first, initial remainder 0, no reflection, no final XOR) under POLY0 = 0x8BB7 or
// POLY1 = 0x755B, XOR-folded to the bucket width: bucket bit i is the XOR of remainder bits j
// with j mod BW == i. The chapter gives the CRC as a bit-serial shift register; this class
// computes the same remainder as the polynomial division of key(x) * x^16 by
// x^16 + POLY(x) (long division of the 76-bit dividend), which is the textbook equivalent of
// the shift register with a zero initial value, and folds by stepping j = i, i + BW, ...
class ita_em_hash;
  static function logic [15:0] poly(int unsigned tbl);
    return (tbl == 0) ? 16'h8BB7 : 16'h755B;
  endfunction

  // Remainder of ({key, 16'h0000}) modulo the degree-16 generator {1, poly}.
  static function logic [15:0] crc(int unsigned tbl, em_key_t key);
    logic [75:0] r;
    logic [16:0] g;
    r = {key, 16'h0000};
    g = {1'b1, poly(tbl)};
    for (int i = 75; i >= 16; i--) begin
      if (r[i]) r[i-:17] = r[i-:17] ^ g;
    end
    return r[15:0];
  endfunction

  static function int unsigned fold(logic [15:0] c, int unsigned bw);
    logic [15:0] h;
    h = '0;
    for (int unsigned i = 0; i < bw; i++) begin
      for (int unsigned j = i; j < 16; j += bw) h[i] = h[i] ^ c[j];
    end
    return int'(h);
  endfunction

  static function int unsigned bucket(int unsigned tbl, em_key_t key, int unsigned bw);
    return fold(crc(tbl, key), bw);
  endfunction
endclass : ita_em_hash
