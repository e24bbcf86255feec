// ita_em_pkg: internal types, widths and hash functions of the exact-match engine (EM).
//
// The two bucket hashes are CRC-16 remainders of the 60-bit key {vid, mac} under two
// different generator polynomials, XOR-folded to the bucket index width. Both are pure XOR
// trees of the key bits (the loops below unroll at elaboration into constant XOR networks).
// The specification chapter "Exact-match engine" gives the same definition for models.
package ita_em_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Bits of one stored entry (a bucket way or a CAM slot), as ita_pkg::em_entry_t.
  localparam int unsigned EM_ENTRY_W = $bits(em_entry_t);
  localparam int unsigned EM_KEY_W = $bits(em_key_t);
  localparam int unsigned EM_WAYS = 4;
  localparam int unsigned EM_WAY_W = $clog2(EM_WAYS);
  localparam int unsigned EM_LOC_W = 16;  // width of em_result_t.loc

  // Generator polynomials (x^16 term implied), not reflected, initial remainder zero.
  // Both have an odd number of terms (no factor x + 1), and after the fold each has full rank
  // on the 12 VID bits and on the low MAC bits at both shipped bucket widths, and the two
  // together have rank 12 on the VID bits (no VID difference collides in both tables).
  localparam logic [15:0] EM_POLY0 = 16'h8BB7;  // CRC-16/T10-DIF
  localparam logic [15:0] EM_POLY1 = 16'h755B;  // CRC-16/OPENSAFETY-B

  // Table select of a maintenance access and of em_result_t.where.
  typedef enum logic [1:0] {
    EMT_HASH0 = 2'd0,
    EMT_HASH1 = 2'd1,
    EMT_CAM   = 2'd2
  } em_tbl_e;

  // Table-access data layout (128 bits, LSB first): bits 73:0 hold em_entry_t (dest.index
  // 9:0, dest.kind 11:10, key.mac 59:12, key.vid 71:60, is_static 72, valid 73); bit 127
  // returns the entry's hit bit on a read and is ignored on a write; other bits read 0 and
  // are ignored on a write.
  localparam int unsigned EM_TA_HIT_BIT = 127;

  // Width of a bucket index, of an entry index {bucket, way}, of a CAM slot index.
  // These take the whole configuration record and read only some of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned bucket_w(cfg_t c);
    return idx_w(c.MAC_BUCKETS);
  endfunction

  function automatic int unsigned entry_idx_w(cfg_t c);
    return bucket_w(c) + EM_WAY_W;
  endfunction

  function automatic int unsigned slot_w(cfg_t c);
    return idx_w(c.MAC_CAM);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // CRC-16 remainder of the 60-bit key, key bit 59 first.
  function automatic logic [15:0] crc16(logic [15:0] poly, logic [EM_KEY_W-1:0] key);
    logic [15:0] crc;
    logic        fb;
    crc = '0;
    for (int i = EM_KEY_W - 1; i >= 0; i--) begin
      fb  = crc[15] ^ key[i];
      crc = {crc[14:0], 1'b0} ^ (fb ? poly : 16'h0000);
    end
    return crc;
  endfunction

  // Fold a 16-bit remainder to bw bits: bucket bit i is the XOR of remainder bits j with
  // j mod bw == i (bw at most 16).
  function automatic logic [15:0] fold16(logic [15:0] crc, int unsigned bw);
    logic [15:0] h;
    h = '0;
    for (int unsigned j = 0; j < 16; j++) begin
      h[j%bw] = h[j%bw] ^ crc[j];
    end
    return h;
  endfunction

  function automatic logic [15:0] em_hash(int unsigned tbl, em_key_t key, int unsigned bw);
    return fold16(crc16((tbl == 0) ? EM_POLY0 : EM_POLY1, key), bw);
  endfunction

  // A destination that the resolver can act on: a port id up to the CPU port, a group index
  // below the configured group count; discard and trap ignore the index. Reads two fields of
  // the configuration record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit dest_ok(cfg_t c, em_dest_t d);
    case (d.kind)
      EMD_PORT:  return 32'(d.index) <= cpu_port(c);
      EMD_GROUP: return 32'(d.index) < c.NGROUPS;
      default:   return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-lookup result of one hash table, after the way compare.
  typedef struct packed {
    logic                hit;
    logic [EM_WAY_W-1:0] way;
    em_dest_t            dest;
    logic                is_static;
  } em_tbl_res_t;

endpackage : ita_em_pkg
