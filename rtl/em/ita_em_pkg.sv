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

  // Table-access data layout of an entry (128 bits, LSB first): bits 75:0 hold em_entry_t
  // (dest.index 9:0, dest.kind 11:10, key.mac 59:12, key.vid 71:60, copy_cpu 72, mirror 73,
  // is_static 74, valid 75); bit 127 returns the entry's hit bit on a read and is ignored on a
  // write; other bits read 0 and are ignored on a write.
  localparam int unsigned EM_TA_HIT_BIT = 127;

  // Learn modes (TBL_EM_CFG.LEARN_MODE).
  typedef enum logic [1:0] {
    EML_OFF      = 2'd0,  // no learn event admitted, the queue is not drained
    EML_HW       = 2'd1,  // hardware learning: the learn engine inserts and moves
    EML_NTF      = 2'd2,  // learn-notify: the CPU reads the queue (TBL_EM_LEARNQ)
    EML_RESERVED = 2'd3   // not a mode: a write of it is refused
  } em_learn_mode_e;

  // Configuration (TBL_EM_CFG index 0); the field positions in the table word follow.
  typedef struct packed {
    em_learn_mode_e learn_mode;
    logic           age_en;      // aging sweeper runs
    logic           age_ntf_en;  // an age-out pulses IRQ_EM_AGE_OUT
    logic [15:0]    learn_gap;   // cycles from one admitted learn event to the next
    logic [31:0]    age_period;  // cycles from one aging visit to the next
    logic [7:0]     ntf_level;   // learn-queue fill that pulses IRQ_EM_LEARN_NTF (0: never)
  } em_cfg_t;

  localparam int unsigned EMC_LEARN_MODE_LSB = 0;  // 2 bits
  localparam int unsigned EMC_AGE_EN_BIT = 2;
  localparam int unsigned EMC_AGE_NTF_BIT = 3;
  localparam int unsigned EMC_LEARN_GAP_LSB = 16;  // 16 bits
  localparam int unsigned EMC_AGE_PERIOD_LSB = 32;  // 32 bits
  localparam int unsigned EMC_NTF_LEVEL_LSB = 64;  // 8 bits
  localparam int unsigned EMC_LQ_FILL_LSB = 96;  // 8 bits, read only
  localparam int unsigned EMC_AGE_SWEEPS_LSB = 112;  // 16 bits, read only

  // Learn queue entry; the TBL_EM_LEARNQ read word holds it in bits 64:0 (mac 47:0, vid 59:48,
  // port 63:60, move 64), a valid bit and the fill level before the read.
  typedef struct packed {
    logic    move;  // the source hit a dynamic entry of another destination (else a miss)
    port_t   port;  // ingress port
    em_key_t key;
  } em_lq_ent_t;

  localparam int unsigned EM_LQ_ENT_W = $bits(em_lq_ent_t);
  localparam int unsigned EMQ_VALID_BIT = 65;
  localparam int unsigned EMQ_FILL_LSB = 72;  // 8 bits

  // Kind of a maintenance slot in the lookup pipeline.
  typedef enum logic {
    EMO_LEARN = 1'b0,  // learn re-check of a learn-queue entry
    EMO_AGE   = 1'b1   // aging visit of one entry
  } em_op_e;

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

  // Learn-queue entries: 32 for a table of at least 1,024 hash entries, else 8.
  function automatic int unsigned lq_depth(cfg_t c);
    return (mac_entries(c) >= 1024) ? 32 : 8;
  endfunction

  // Stored width of dest.index: a port id up to the CPU port or a group index below the group
  // count, the wider of the two (Edge-switch 10 bits, Lab-min 3). A destination the resolver
  // can act on always fits (dest_ok); the index bits above are not stored (they read 0).
  function automatic int unsigned dest_idx_w(cfg_t c);
    return idx_w((all_ports(c) > c.NGROUPS) ? all_ports(c) : c.NGROUPS);
  endfunction

  // Bits of an entry as the entry storage, a CAM slot or a write register stores it.
  function automatic int unsigned stored_entry_w(cfg_t c);
    return EM_ENTRY_W - GROUP_W + dest_idx_w(c);
  endfunction

  // Of a stored entry, the destination word (kind and stored index, the low bits) and the key
  // word above it (valid, static, mirror, copy-to-CPU and key: 64 bits in every configuration).
  function automatic int unsigned stored_dest_w(cfg_t c);
    return $bits(em_dest_kind_e) + dest_idx_w(c);
  endfunction

  function automatic int unsigned stored_key_w(cfg_t c);
    return stored_entry_w(c) - stored_dest_w(c);
  endfunction

  // Entry storage of a hash table (ita_em_store): in flops when the table holds at most
  // RAM_FLOP_MAX_BITS bits (Lab-min), else in RAM banks (Edge-switch).
  function automatic bit store_in_flops(cfg_t c);
    return stored_entry_w(c) * EM_WAYS * c.MAC_BUCKETS <= ita_common_pkg::RAM_FLOP_MAX_BITS;
  endfunction

  // Writes executed before a lookup's stage C that the storage does not yet hold at stage C
  // and the table forwards from its write registers (the write of stage C's own cycle is
  // forwarded from the write port in every organization): flops 0 (the flops hold every
  // write up to the cycle before stage C); RAM banks 2 (a write reaches the banks the cycle
  // after it executes, and the banks are read at stage R).
  function automatic int unsigned store_fwd_regs(cfg_t c);
    return store_in_flops(c) ? 0 : 2;
  endfunction

  // RAM banks: buckets per bank of the key words (128, the depth of the deepest
  // register-file tile, so that a bank of one way is one tile) and of the destination words
  // (512: the RAM map packs four narrow words into one row of such a tile).
  localparam int unsigned EM_KEY_BANK_D = 128;
  localparam int unsigned EM_DEST_BANK_D = 512;

  function automatic int unsigned key_bank_d(cfg_t c);
    return (c.MAC_BUCKETS < EM_KEY_BANK_D) ? c.MAC_BUCKETS : EM_KEY_BANK_D;
  endfunction

  function automatic int unsigned dest_bank_d(cfg_t c);
    return (c.MAC_BUCKETS < EM_DEST_BANK_D) ? c.MAC_BUCKETS : EM_DEST_BANK_D;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // An entry as stored, in the low stored_entry_w(c) bits (the bits above are zero): the
  // fields of em_entry_t above dest.index moved down onto the index's stored bits.
  function automatic logic [EM_ENTRY_W-1:0] entry_pack(cfg_t c, em_entry_t e);
    logic [EM_ENTRY_W-1:0] v;
    logic [EM_ENTRY_W-1:0] m;
    v = e;
    m = EM_ENTRY_W'((1 << dest_idx_w(c)) - 1);
    return ((v >> GROUP_W) << dest_idx_w(c)) | (v & m);
  endfunction

  // The entry of a stored word (bits above stored_entry_w(c) zero): index bits above
  // dest_idx_w(c) read 0.
  function automatic em_entry_t entry_unpack(cfg_t c, logic [EM_ENTRY_W-1:0] v);
    logic [EM_ENTRY_W-1:0] m;
    m = EM_ENTRY_W'((1 << dest_idx_w(c)) - 1);
    return em_entry_t'(((v >> dest_idx_w(c)) << GROUP_W) | (v & m));
  endfunction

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
    logic                mirror;
    logic                copy_cpu;
  } em_tbl_res_t;

  // First invalid way of a bucket (or slot of the CAM), for a learn insert.
  typedef struct packed {
    logic                vld;
    logic [EM_WAY_W-1:0] way;
  } em_free_t;

  // Entry state that an aging visit decides on (stage S).
  typedef struct packed {
    logic valid;
    logic is_static;
    logic hit;
  } em_age_st_t;

endpackage : ita_em_pkg
