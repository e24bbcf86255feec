// ita_ram_map_pkg: the RAM map of the ASAP7 flow (synthesis only, read with ITA_ASAP7).
//
// Decides, for a RAM wrapper of W x D bits, whether it is built from the platform's macros or
// from flops, which register-file macro shape tiles it and how many narrow words share one
// macro word. Arrays above RAM_FLOP_MAX_BITS
// are always macros. A smaller array of at least RF_MIN_DEPTH words goes into register-file
// tiles (one read, one write port) when their area, placement halo included, is well below
// that of the flop array (flip-flop, write-enable multiplexer and share of the read
// multiplexer per bit): flops must cost RF_GAIN_PCT percent of the tiles or more.
// Areas in units of 0.01 um2, from the platform's macro abstracts and standard cells.
package ita_ram_map_pkg;

  import ita_common_pkg::*;

  localparam int unsigned RF_MIN_DEPTH = 16;
  localparam int unsigned RF_GAIN_PCT = 150;
  localparam int unsigned FLOP_BIT_AREA = 45;  // flop array, per bit
  localparam int unsigned HALO_UM = 2;  // MACRO_PLACE_HALO of the flow settings, per side

  // Register-file shapes: 0 = 32x46, 1 = 64x64, 2 = 128x64 (words x bits).
  localparam int unsigned RF_SHAPES = 3;

  function automatic int unsigned rf_w(int unsigned s);
    return (s == 0) ? 46 : 64;
  endfunction

  function automatic int unsigned rf_d(int unsigned s);
    return (s == 0) ? 32 : (s == 1) ? 64 : 128;
  endfunction

  // Macro outline in 0.01 um (fakeregfile_32x46: 6.08 x 16.8, 64x64: 8.36 x 28.0,
  // 128x64: 8.36 x 33.6), plus the halo on each side.
  function automatic int unsigned rf_tile_area(int unsigned s);
    int unsigned x;
    int unsigned y;
    x = ((s == 0) ? 608 : 836) + 2 * 100 * HALO_UM;
    y = ((s == 0) ? 1680 : (s == 1) ? 2800 : 3360) + 2 * 100 * HALO_UM;
    return (x * y) / 100;
  endfunction

  function automatic int unsigned rf_tiles(int unsigned w, int unsigned d, int unsigned s);
    return ((w + rf_w(s) - 1) / rf_w(s)) * ((d + rf_d(s) - 1) / rf_d(s));
  endfunction

  // The shape whose tiles take the least area (the first of equal ones).
  function automatic int unsigned rf_shape(int unsigned w, int unsigned d);
    int unsigned best;
    best = 0;
    for (int unsigned s = 1; s < RF_SHAPES; s++) begin
      if (rf_tiles(w, d, s) * rf_tile_area(s) < rf_tiles(w, d, best) * rf_tile_area(best)) begin
        best = s;
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_area(int unsigned w, int unsigned d);
    return rf_tiles(w, d, rf_shape(w, d)) * rf_tile_area(rf_shape(w, d));
  endfunction

  // Packing of a narrow array: K = 2**rf_pack_log(w, d) words of w bits share one macro word
  // of K * w bits (at most the widest macro word); the write mask writes one of them, the
  // low address bits select one on a read. K is the power of two that gives the least tile
  // area (the smallest of equal ones), for d / K rows.
  localparam int unsigned RF_MAX_W = 64;

  function automatic int unsigned rf_pack_log(int unsigned w, int unsigned d);
    int unsigned best;
    best = 0;
    for (int unsigned k = 1; (w << k) <= RF_MAX_W && (d >> k) >= 2; k++) begin
      if (rf_area(
              w << k, (d + (1 << k) - 1) >> k
          ) < rf_area(
              w << best, (d + (1 << best) - 1) >> best
          )) begin
        best = k;
      end
    end
    return best;
  endfunction

  // Area of the tiles of a w x d array after packing.
  function automatic int unsigned rf_packed_area(int unsigned w, int unsigned d);
    int unsigned k;
    k = rf_pack_log(w, d);
    return rf_area(w << k, (d + (1 << k) - 1) >> k);
  endfunction

  // 1: a one-read one-write or dual-clock array goes into register-file tiles.
  function automatic bit use_rf(int unsigned w, int unsigned d);
    if (w * d > RAM_FLOP_MAX_BITS) begin
      return 1'b1;
    end
    if (d < RF_MIN_DEPTH) begin
      return 1'b0;
    end
    return (100 * w * d * FLOP_BIT_AREA) >= (RF_GAIN_PCT * rf_packed_area(w, d));
  endfunction

  // One-port macros of ita_ram_1p_asap7: 0 = fakeram7_256x256, 1 = fakeram7_64x256,
  // 2 = fakeram7_2048x39, 3 = fakeram7_256x32, 4 = fakeram7_128x64 (sizes from the platform's
  // LEF files, in units of 0.01 um, with the placement halo on every side). An array takes
  // the shape whose tiles, halo included, take the least area.
  localparam int unsigned M1P_SHAPES = 5;

  function automatic int unsigned m1p_w(int unsigned s);
    return (s <= 1) ? 256 : (s == 2) ? 39 : (s == 3) ? 32 : 64;
  endfunction

  function automatic int unsigned m1p_d(int unsigned s);
    return (s == 0) ? 256 : (s == 1) ? 64 : (s == 2) ? 2048 : (s == 3) ? 256 : 128;
  endfunction

  function automatic longint unsigned m1p_tile_area(int unsigned s);
    longint unsigned x;
    longint unsigned y;
    x = ((s <= 1) ? 3325 : (s == 2) ? 2033 : (s == 3) ? 836 : 1672) + 2 * 100 * HALO_UM;
    y = ((s == 0) ? 8400 : (s == 1) ? 4680 : (s == 2) ? 16660 : (s == 3) ? 4200 : 2160) +
        2 * 100 * HALO_UM;
    return x * y;
  endfunction

  function automatic longint unsigned m1p_area(int unsigned w, int unsigned d, int unsigned s);
    return longint'((w + m1p_w(s) - 1) / m1p_w(s)) * longint'((d + m1p_d(s) - 1) / m1p_d(s)) *
        m1p_tile_area(s);
  endfunction

  function automatic int unsigned m1p_shape(int unsigned w, int unsigned d);
    int unsigned best;
    best = 0;
    for (int unsigned s = 1; s < M1P_SHAPES; s++) begin
      if (m1p_area(w, d, s) < m1p_area(w, d, best)) begin
        best = s;
      end
    end
    return best;
  endfunction

endpackage : ita_ram_map_pkg
