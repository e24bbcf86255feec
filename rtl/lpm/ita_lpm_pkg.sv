// ita_lpm_pkg: trie geometry, node pools and entry layout of the prefix-match engine (LPM).
//
// The trie has LPM_LEVELS levels of stride LPM_STRIDE; level k uses key bits
// [63-8k -: 8]. A node is 2^LPM_STRIDE entries; level k holds lpm_nodes(CFG, k) nodes in one
// RAM, entry c of node n at address {n, c}. The pools follow the route mix of the
// specification chapter "Prefix-match engine (LPM)", computed from the configuration's prefix
// counts. lpm_ta_entry_t is the table-access layout of a node entry and of a root entry.
package ita_lpm_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  localparam int unsigned LPM_LEVELS = 8;
  localparam int unsigned LPM_STRIDE = 8;
  localparam int unsigned LPM_NODE_ENTRIES = 1 << LPM_STRIDE;
  localparam int unsigned LPM_FAMILIES = 3;  // IPv4, IPv6, MPLS (family 3 is reserved)
  localparam int unsigned LPM_ROOT_NODES = 4;  // level-0 pool: one per family and a spare
  localparam int unsigned LPM_LEVEL_W = 3;  // level field of a TBL_LPM_NODE index
  localparam int unsigned LPM_NODE_W = 9;  // node field of a TBL_LPM_NODE index
  localparam int unsigned LPM_MAX_NODES = 1 << LPM_NODE_W;
  localparam int unsigned LPM_TA_NHOP_W = 12;  // next-hop field of the table-access layout
  // Cycles after a node or root write until every lookup that could have read the old entry
  // has left the engine and had its next hop read by the resolver.
  localparam int unsigned LPM_DRAIN = LPM_LATENCY + 2;
  // TBL_LPM_STATUS indices: 0 status, 1 .. LPM_LEVELS pool size of level index - 1.
  localparam int unsigned LPM_STATUS_ENTRIES = 1 + LPM_LEVELS;

  // Table-access layout of a node entry and of a root entry (LSB first in the data word).
  typedef struct packed {
    logic                     child_vld;  // 28: child (root: level-0 node) pointer valid
    logic [2:0]               rsvd1;      // 27:25
    logic [LPM_NODE_W-1:0]    child;      // 24:16: node index at the next level
    logic [2:0]               rsvd0;      // 15:13
    logic                     nh_vld;     // 12: a prefix ends here (root: default route)
    logic [LPM_TA_NHOP_W-1:0] nhop;       // 11:0
  } lpm_ta_entry_t;

  function automatic int unsigned lpm_max(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The functions take the whole configuration record and read only some of its fields.

  // Blocks (nodes in use) of level k >= 1 over the three families, by the route mix.
  function automatic int unsigned lpm_blocks(cfg_t c, int unsigned k);
    int unsigned p4;
    int unsigned p6;
    int unsigned v4;
    int unsigned v6;
    int unsigned mp;
    p4 = c.IPV4_PREFIXES;
    p6 = c.IPV6_PREFIXES;
    v4 = 0;
    v6 = 0;
    mp = 0;
    case (k)
      1: begin
        v4 = lpm_max(1, p4 / 256);
        v6 = lpm_max(1, p6 / 256);
        mp = 1;
      end
      2: begin
        v4 = lpm_max(2, p4 / 64);
        v6 = lpm_max(1, p6 / 256);
        mp = lpm_max(1, p6 / 256);
      end
      3: begin
        v4 = lpm_max(2, p4 / 32);
        v6 = lpm_max(1, p6 / 128);
      end
      4: v6 = lpm_max(1, p6 / 128);
      5: v6 = lpm_max(1, p6 / 32);
      6, 7: v6 = lpm_max(2, p6 / 16);
      default: ;
    endcase
    return v4 + v6 + mp;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Nodes of level k: the blocks and 1 + blocks/8 spares; level 0 holds the family roots'
  // nodes and a spare. 0 past the last level.
  function automatic int unsigned lpm_nodes(cfg_t c, int unsigned k);
    int unsigned b;
    if (k == 0) begin
      return LPM_ROOT_NODES;
    end else if (k >= LPM_LEVELS) begin
      return 0;
    end
    b = lpm_blocks(c, k);
    return b + 1 + b / 8;
  endfunction

  // Largest pool over the levels (the init sweep's length in nodes).
  function automatic int unsigned lpm_max_nodes(cfg_t c);
    int unsigned m;
    m = 0;
    for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
      m = lpm_max(m, lpm_nodes(c, k));
    end
    return m;
  endfunction

  // 1 when every pool fits the node field of the table-access index and the next-hop index
  // fits the entry's next-hop field.
  function automatic bit lpm_cfg_check(cfg_t c);
    bit ok;
    ok = (c.NHOPS >= 2) && (c.NHOPS <= (1 << LPM_TA_NHOP_W));
    for (int unsigned k = 0; k < LPM_LEVELS; k++) begin
      ok &= (lpm_nodes(c, k) >= 1) && (lpm_nodes(c, k) <= LPM_MAX_NODES);
    end
    return ok;
  endfunction

endpackage : ita_lpm_pkg
