// ita_fhash_pkg: uses, message layout, CRC columns and mixing steps of the flow hash (FHASH).
//
// The hash of a use is MIX(CRC(M), seed) over the message M of FH_MSG_W bits in which the
// fields that the use selects stand at fixed places (others zero), with the pairs of source
// and destination fields ordered when the use is symmetric (specification chapter "Flow
// hash"). The CRC of a fixed-length message is linear: it is the XOR of the columns (the CRC
// of the message with only that bit set, x^(p+n) mod P(x)) of its set bits; fh_rows32 and
// fh_rows16 give them as one row per CRC bit, computed at elaboration.
package ita_fhash_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // The package holds layouts that the tests use too, and its functions take whole records
  // of which they read some fields.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned FH_USES = 3;  // hashes per frame
  localparam int unsigned FH_ECMP = 0;
  localparam int unsigned FH_LAG = 1;
  localparam int unsigned FH_VXLAN = 2;  // UDP source port of an encapsulated frame
  localparam int unsigned FH_HASH_W = 32;

  // Cycles from a frame to its hashes: fields, pair order, contributions, selection, three
  // mixing steps, output register.
  localparam int unsigned FHASH_LATENCY = 8;

  localparam logic [7:0] TBL_FHASH_CFG = 8'hA8;

  // CRC polynomials without their x^n term.
  localparam logic [31:0] FH_POLY32 = 32'h04C1_1DB7;  // CRC-32 (IEEE 802.3)
  localparam logic [15:0] FH_POLY16 = 16'h1021;  // CRC-16 (CCITT)

  // -----------------------------------------------------------------------------------------
  // Message fields: select bit, place (lsb) and width in M
  // -----------------------------------------------------------------------------------------
  typedef enum int unsigned {
    FHF_PORT      = 0,
    FHF_VID       = 1,
    FHF_ETHERTYPE = 2,
    FHF_MAC_DA    = 3,
    FHF_MAC_SA    = 4,
    FHF_MPLS      = 5,  // outer and inner label
    FHF_IP_SRC    = 6,
    FHF_IP_DST    = 7,
    FHF_IP_PROTO  = 8,
    FHF_L4_SPORT  = 9,
    FHF_L4_DPORT  = 10
  } fh_field_e;
  localparam int unsigned FH_FIELDS = 11;
  localparam int unsigned FH_MSG_W = 464;
  localparam int unsigned FH_FIELD_MAX_W = 128;

  function automatic int unsigned fh_lsb(int unsigned f);
    case (f)
      FHF_PORT: return 460;
      FHF_VID: return 448;
      FHF_ETHERTYPE: return 432;
      FHF_MAC_DA: return 384;
      FHF_MAC_SA: return 336;
      FHF_MPLS: return 296;
      FHF_IP_SRC: return 168;
      FHF_IP_DST: return 40;
      FHF_IP_PROTO: return 32;
      FHF_L4_SPORT: return 16;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned fh_width(int unsigned f);
    case (f)
      FHF_PORT: return 4;
      FHF_VID: return 12;
      FHF_ETHERTYPE: return 16;
      FHF_MAC_DA: return 48;
      FHF_MAC_SA: return 48;
      FHF_MPLS: return 40;
      FHF_IP_SRC: return 128;
      FHF_IP_DST: return 128;
      FHF_IP_PROTO: return 8;
      default: return 16;
    endcase
  endfunction

  // Symmetric pairs: the source field and the destination field of pair i.
  localparam int unsigned FH_PAIRS = 3;

  function automatic int unsigned fh_pair_src(int unsigned i);
    return (i == 0) ? FHF_MAC_SA : (i == 1) ? FHF_IP_SRC : FHF_L4_SPORT;
  endfunction

  function automatic int unsigned fh_pair_dst(int unsigned i);
    return (i == 0) ? FHF_MAC_DA : (i == 1) ? FHF_IP_DST : FHF_L4_DPORT;
  endfunction

  // The message of a frame with every field present (fields of absent headers zero), before
  // ordering and selection.
  function automatic logic [FH_MSG_W-1:0] fh_message(parse_result_t r, port_t port, vid_t vid);
    logic ip;
    logic l4;
    ip = r.present[HDR_IPV4] || r.present[HDR_IPV6];
    l4 = r.present[HDR_TCP] || r.present[HDR_UDP];
    return {
      port,
      vid,
      r.ethertype,
      r.mac_da,
      r.mac_sa,
      r.present[HDR_MPLS0] ? r.mpls0[31:12] : 20'd0,
      r.present[HDR_MPLS1] ? r.mpls1[31:12] : 20'd0,
      ip ? r.ip_src : 128'd0,
      ip ? r.ip_dst : 128'd0,
      ip ? r.ip_proto : 8'd0,
      l4 ? r.l4_sport : 16'd0,
      l4 ? r.l4_dport : 16'd0
    };
  endfunction

  // -----------------------------------------------------------------------------------------
  // CRC rows: bit j of the CRC of a message m is the XOR of m & row j. Column p (the CRC of
  // the message with only bit p set) is x^(p+n) mod P(x): P for p = 0, and each next column
  // the previous one times x, reduced.
  // -----------------------------------------------------------------------------------------
  typedef logic [31:0][FH_MSG_W-1:0] fh_rows32_t;
  typedef logic [15:0][FH_MSG_W-1:0] fh_rows16_t;

  function automatic fh_rows32_t fh_rows32();
    fh_rows32_t rows;
    logic [31:0] col;
    col = FH_POLY32;
    for (int unsigned p = 0; p < FH_MSG_W; p++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        rows[j][p] = col[j];
      end
      col = {col[30:0], 1'b0} ^ (col[31] ? FH_POLY32 : 32'd0);
    end
    return rows;
  endfunction

  function automatic fh_rows16_t fh_rows16();
    fh_rows16_t rows;
    logic [15:0] col;
    col = FH_POLY16;
    for (int unsigned p = 0; p < FH_MSG_W; p++) begin
      for (int unsigned j = 0; j < 16; j++) begin
        rows[j][p] = col[j];
      end
      col = {col[14:0], 1'b0} ^ (col[15] ? FH_POLY16 : 16'd0);
    end
    return rows;
  endfunction

  // The message bits of field f.
  function automatic logic [FH_MSG_W-1:0] fh_fmask(int unsigned f);
    logic [FH_MSG_W-1:0] m;
    m = '0;
    for (int unsigned i = 0; i < fh_width(f); i++) begin
      m[fh_lsb(f)+i] = 1'b1;
    end
    return m;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Configuration of one use (TBL_FHASH_CFG layout, LSB first)
  // -----------------------------------------------------------------------------------------
  localparam int unsigned FHC_SEED_LSB = 0;
  localparam int unsigned FHC_SEL_LSB = 32;
  localparam int unsigned FHC_SYM_BIT = 48;
  localparam int unsigned FHC_POLY_BIT = 49;

  typedef struct packed {
    logic                 poly;  // 0: CRC-32, 1: CRC-16
    logic                 sym;   // symmetric: source and destination ordered
    logic [FH_FIELDS-1:0] sel;   // field select, bit = fh_field_e
    logic [31:0]          seed;
  } fh_cfg_t;

  // -----------------------------------------------------------------------------------------
  // Mixing steps (arithmetic modulo 2^32)
  // -----------------------------------------------------------------------------------------
  function automatic logic [31:0] fh_mix1(logic [31:0] c, logic [31:0] seed);
    logic [31:0] m0;
    m0 = c ^ seed;
    return m0 + (m0 << 9);
  endfunction

  function automatic logic [31:0] fh_mix2(logic [31:0] m1, logic [31:0] seed);
    logic [31:0] m2;
    m2 = m1 ^ (m1 >> 15);
    return m2 + {seed[15:0], seed[31:16]};
  endfunction

  function automatic logic [31:0] fh_mix3(logic [31:0] m3);
    return m3 ^ (m3 >> 13);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Result
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic                              vld;
    logic [FH_USES-1:0][FH_HASH_W-1:0] hash;  // hash[u] of use u
  } fhash_result_t;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage : ita_fhash_pkg
