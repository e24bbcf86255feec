// ita_acl_pkg: slot counts, key, action and table-access layouts of the ternary ACL (ACL).
//
// The table has acl_slots(CFG) slots of ACL_KEY_W bits (value and mask); an IPv4 or L2 entry
// takes one slot, an IPv6 entry the even slot 2i (key acl_key_t) and the odd slot 2i+1 (upper
// key, the upper 96 bits of both addresses). The layouts and rules are those of the
// specification chapter "Ternary ACL". The new drop and trap codes and the table ids are named
// here until the shared package takes them over.
package ita_acl_pkg;

  // The package holds the codes and layouts the resolver and the tests use too, and its
  // functions take whole parse results and actions of which they read some fields.
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  localparam int unsigned ACL_MAX_SLOTS = 512;
  localparam int unsigned ACL_IDX_W = $clog2(ACL_MAX_SLOTS);  // entry (slot) index
  localparam int unsigned ACL_KEY_W = 256;  // bits of a slot's value and of its mask
  localparam int unsigned ACL_CHUNK_W = 64;  // bits of a compare chunk reduced in cycle 1
  localparam int unsigned ACL_CHUNKS = ACL_KEY_W / ACL_CHUNK_W;
  localparam int unsigned ACL_RADIX = 8;  // inputs of one priority-tree node
  localparam int unsigned ACL_UKEY_LSB = 64;  // bits below are not compared by an upper half
  // Cycles from a lookup to its result: key, compare, match, three priority levels, action
  // RAM read, result register.
  localparam int unsigned ACL_LATENCY = 8;
  // Cycles from the slot write of a commit to its action RAM write: the distance between a
  // lookup's compare (cycle 1) and its action read (cycle 6).
  localparam int unsigned ACL_ACT_DELAY = 5;

  // New codes (specification chapter "Ternary ACL", section "Action").
  localparam logic [5:0] DROP_ACL = 6'd24;
  localparam logic [3:0] TRAP_ACL = 4'd10;
  localparam logic [3:0] TRAP_ACL_COPY = 4'd11;

  // Table ids of the unit.
  localparam logic [7:0] TBL_ACL_ENTRY = 8'hA0;
  localparam logic [7:0] TBL_ACL_CFG = 8'hA1;

  // TBL_ACL_ENTRY words (index bits 3:0) and TBL_ACL_CFG indices.
  localparam int unsigned ACL_WORD_W = 4;
  localparam logic [ACL_WORD_W-1:0] ACL_W_STG_A = 4'd0;  // 0..3: value lo, hi, mask lo, hi
  localparam logic [ACL_WORD_W-1:0] ACL_W_STG_B = 4'd4;  // 4..7: the same for the upper half
  localparam logic [ACL_WORD_W-1:0] ACL_W_CTRL = 4'd8;  // control word: the commit
  localparam int unsigned ACL_CFG_DEFAULT = 0;
  localparam int unsigned ACL_CFG_STATUS = 1;

  // Control word bits.
  localparam int unsigned ACL_CW_VALID = 0;
  localparam int unsigned ACL_CW_IPV6 = 1;
  localparam int unsigned ACL_CW_UPPER = 2;
  localparam int unsigned ACL_CW_ACT_LSB = 8;

  // Slots of a configuration: Edge-switch 512, Lab-min 16.
  function automatic int unsigned acl_slots(cfg_t c);
    return (c == CFG_LAB) ? 16 : 512;
  endfunction

  function automatic bit acl_cfg_check(cfg_t c);
    int unsigned n;
    n = acl_slots(c);
    return is_pow2(n) && (n >= 2 * ACL_RADIX) && (n <= ACL_MAX_SLOTS);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Key (also the layout of a slot's value and mask); the first field is the most significant
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    port_t       port;       // 255:252
    vid_t        vid;        // 251:240
    logic [15:0] ethertype;  // 239:224
    mac_t        mac_da;     // 223:176
    mac_t        mac_sa;     // 175:128
    logic [31:0] ip_src;     // 127:96: IPv4 address, or the low 32 bits of the IPv6 one
    logic [31:0] ip_dst;     // 95:64
    logic [7:0]  ip_proto;   // 63:56
    logic [7:0]  tos;        // 55:48: {dscp, ecn}
    logic [15:0] l4_sport;   // 47:32
    logic [15:0] l4_dport;   // 31:16
    logic [7:0]  tcp_flags;  // 15:8
    logic [7:0]  flags;      // 7:0: see acl_flags()
  } acl_key_t;

  // Flags byte: VLAN0, VLAN1, MPLS0, IPv4, IPv6, TCP, UDP present (bits 0 to 6), fragmented.
  function automatic logic [7:0] acl_flags(parse_result_t r);
    return {
      r.fragmented,
      r.present[HDR_UDP],
      r.present[HDR_TCP],
      r.present[HDR_IPV6],
      r.present[HDR_IPV4],
      r.present[HDR_MPLS0],
      r.present[HDR_VLAN1],
      r.present[HDR_VLAN0]
    };
  endfunction

  // Key of a lookup; fields of absent headers are zero.
  function automatic acl_key_t acl_key(parse_result_t r, port_t port, vid_t vid);
    acl_key_t k;
    logic     ip;
    logic     l4;
    ip = r.present[HDR_IPV4] || r.present[HDR_IPV6];
    l4 = r.present[HDR_TCP] || r.present[HDR_UDP];
    k.port = port;
    k.vid = vid;
    k.ethertype = r.ethertype;
    k.mac_da = r.mac_da;
    k.mac_sa = r.mac_sa;
    k.ip_src = ip ? r.ip_src[31:0] : '0;
    k.ip_dst = ip ? r.ip_dst[31:0] : '0;
    k.ip_proto = ip ? r.ip_proto : '0;
    k.tos = ip ? {r.dscp, r.ecn} : '0;
    k.l4_sport = l4 ? r.l4_sport : '0;
    k.l4_dport = l4 ? r.l4_dport : '0;
    k.tcp_flags = r.present[HDR_TCP] ? r.tcp_flags : '0;
    k.flags = acl_flags(r);
    return k;
  endfunction

  // Upper key: compared by the upper half of an IPv6 entry in bits 255:64.
  function automatic logic [ACL_KEY_W-1:0] acl_ukey(parse_result_t r);
    logic ip;
    ip = r.present[HDR_IPV4] || r.present[HDR_IPV6];
    return ip ? {r.ip_src[127:32], r.ip_dst[127:32], 64'd0} : '0;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Action
  // -----------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ACL_PERMIT   = 2'd0,  // the resolver decides as without the ACL
    ACL_DENY     = 2'd1,  // drop, DROP_ACL
    ACL_TRAP     = 2'd2,  // to the CPU port, TRAP_ACL
    ACL_REDIRECT = 2'd3   // to the redirect destination
  } acl_fwd_e;

  typedef enum logic [1:0] {
    ACL_RD_PORT  = 2'd0,  // a port, queue from the traffic class
    ACL_RD_QUEUE = 2'd1,  // a port and queue
    ACL_RD_LAG   = 2'd2,  // a link aggregate
    ACL_RD_RSVD  = 2'd3   // refused on a write
  } acl_rd_kind_e;

  typedef struct packed {
    logic [5:0]   dscp;         // 31:26: DSCP for remark_dscp
    logic         remark_dscp;  // 25
    logic [2:0]   tc;           // 24:22: traffic class for set_tc
    logic         set_tc;       // 21
    logic         copy_cpu;     // 20: also a copy to the CPU port (TRAP_ACL_COPY)
    logic         mirror;       // 19: also a copy to the mirror port
    logic [7:0]   rd_lag;       // 18:11: redirect LAG
    queue_t       rd_queue;     // 10:8: redirect queue
    port_t        rd_port;      // 7:4: redirect port
    acl_rd_kind_e rd_kind;      // 3:2
    acl_fwd_e     fwd;          // 1:0
  } acl_action_t;
  localparam int unsigned ACL_ACT_W = $bits(acl_action_t);

  // 1 when an action may be written: a redirect names a kind that exists and a port and
  // queue that the configuration has.
  function automatic bit acl_action_ok(acl_action_t a, cfg_t c);
    bit ok;
    ok = 1'b1;
    if (a.fwd == ACL_REDIRECT) begin
      ok &= (a.rd_kind != ACL_RD_RSVD);
      if (a.rd_kind == ACL_RD_PORT || a.rd_kind == ACL_RD_QUEUE) begin
        ok &= (32'(a.rd_port) <= cpu_port(c));
      end
      if (a.rd_kind == ACL_RD_QUEUE) begin
        ok &= (32'(a.rd_queue) < c.NQUEUES);
      end
    end
    return ok;
  endfunction

  // What the control shadow stores per slot: the control word's bits 2:0 and the action.
  typedef struct packed {
    logic        upper;
    logic        ipv6;
    logic        valid;
    acl_action_t action;
  } acl_ctl_t;

  // A slot's value and mask as the key shadow stores them.
  typedef struct packed {
    logic [ACL_KEY_W-1:0] mask;
    logic [ACL_KEY_W-1:0] value;
  } acl_vm_t;

  // -----------------------------------------------------------------------------------------
  // Result and hit event
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic                 vld;
    logic                 hit;
    logic [ACL_IDX_W-1:0] index;   // entry index of the hit, 0 on a miss
    acl_action_t          action;  // the entry's action, or the default action on a miss
  } acl_result_t;

  typedef struct packed {
    logic                 vld;
    logic [ACL_IDX_W-1:0] idx;    // entry index
    len_t                 bytes;  // frame length
  } acl_hit_evt_t;

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage : ita_acl_pkg
