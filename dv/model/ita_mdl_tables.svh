// ita_mdl_tables: the switch's configuration and tables as the test programmed them, in the
// reference model's own terms. The register layer writes the same contents into the switch
// through the table-access window; the model reads them from here.
//
// MAC entries written while traffic runs: log_mac() records each write with the core cycle in
// which the exact-match engine executes it (the exact-match chapter, "Ordering and
// read-after-write forwarding": a table-access write executes the cycle after its request).
// While view_en is set, lookup_mac() answers for the table as it stood after every logged
// write executed at or before view_cycle (the writes a lookup sees, by that chapter's rule),
// and for keys never logged as the table stands.
class ita_mdl_tables;
  // Which priority field of a frame sets its traffic class (per ingress port)
  typedef enum int unsigned {
    TC_PORT = 0,  // the port's default priority
    TC_PCP  = 1,  // PCP of the outer tag, the port default when untagged
    TC_DSCP = 2   // DSCP of the IP header, as TC_PCP without an IP header
  } tc_src_e;

  typedef struct {
    bit          valid;
    bit [8:0]    member;       // ingress ports (CPU port included) allowed in the VLAN
    bit [8:0]    untagged;     // egress ports that send the VLAN untagged
    int unsigned flood_group;
    bit          learn_en;
    bit          route_en;
  } vlan_t;

  typedef struct {
    int unsigned default_vid;
    bit [2:0]    default_pri;
    tc_src_e     tc_src;
    bit          mirror;       // ingress mirror
    bit          egr_mirror;   // egress mirror (unicast destination)
    bit          learn_en;     // learning enable of the ingress port
  } port_t;

  // Next hop: forwarding half (resolver) and rewrite half (editor)
  typedef enum int unsigned {
    NH_DROP    = 0,
    NH_FORWARD = 1,
    NH_TRAP    = 2
  } nh_action_e;
  typedef struct {
    int unsigned       port;
    int unsigned       queue;
    bit                qsel;         // 1: queue, 0: the traffic class
    nh_action_e        action;
    bit                mirror;
    bit                copy_cpu;
    int unsigned       vid;          // egress VID
    bit                untagged;     // egress untagged
    // rewrite half (the packet editor chapter, "Next-hop rewrite half")
    bit [47:0]         dmac;
    bit [47:0]         smac;
    bit                smac_router;  // the source MAC is the router MAC
    bit [19:0]         label0;       // swapped label, outermost pushed label
    bit [19:0]         label1;       // second pushed label
    ita_pkg::mpls_op_e mpls_op;
    bit                push2;        // push two labels
    bit [2:0]          tc;
    bit                tc_set;
    bit [7:0]          ttl;
    bit                ttl_set;
    int unsigned       evid;         // egress VID decided by the editor (evid_en)
    bit                evid_en;
    bit                evid_untag;
  } nhop_t;

  // Multicast group (resolver) and replication-list entry (replicator)
  typedef struct {
    int unsigned base;
    int unsigned len;
    bit          excl_src;
  } group_t;
  typedef struct {
    int unsigned port;
    bit          untagged;
    int unsigned vid;
    bit          routed;
    int unsigned nhop;
  } rep_t;

  // A route of one family (ita_pkg::lpm_family_e): the prefix left-aligned in 64 bits
  // Changes under traffic: a route is in the set from add_lo (certainly from add_hi) and out of
  // it from del_lo (certainly from del_hi), in the cycles of the lookups' keys; the commit's
  // cycle is known only within such a window (the prefix-match chapter serves a node write in
  // a free slot). Routes written before traffic have 0 and the largest cycle.
  typedef struct {
    int unsigned     family;
    bit [63:0]       prefix;
    int unsigned     len;
    int unsigned     nhop;
    longint unsigned add_lo;
    longint unsigned add_hi;
    longint unsigned del_lo;
    longint unsigned del_hi;
  } route_t;

  ita_mdl_cfg                cfg;
  // MAC table: key {vid, mac} -> entry (valid, static, destination)
  ita_pkg::em_entry_t        mac[bit                     [59:0]];
  vlan_t                     vlan[int unsigned];
  port_t                     port[int unsigned];
  bit                 [ 2:0] pcp_map               [ 8];
  bit                 [ 2:0] dscp_map              [64];
  bit                 [47:0] router_mac;
  // Routing, replication and the resolver's configuration entry
  nhop_t                     nhop[int unsigned];
  group_t                    group[int unsigned];
  rep_t                      rep[int unsigned];
  route_t                    routes                [ $];
  int unsigned               mir_port;
  int unsigned               mir_queue;
  bit                        trap_no_route;
  bit                        trap_ttl;
  bit                        trap_ipx;
  bit                        rx_en[int unsigned];
  bit                        tx_en[int unsigned];
  int unsigned               max_len[int unsigned];
  // Admission configuration of the buffer manager (its chapter, "Enqueue stage and
  // admission"): per global queue the alpha code and the reserve in cells (TBL_BM_QADM), per
  // port the cell limit and its enable (TBL_BM_PADM). The model does not time admission
  // drops; it holds the configuration for the read-back checks and the tests that reason
  // about it. The chapter's reset state: ALPHA code 7 (alpha 1), a reserve of one cell, no
  // port limit.
  localparam int unsigned ADM_ALPHA_RESET = 7;
  localparam int unsigned ADM_RESERVE_RESET = 1;
  int unsigned adm_alpha[int unsigned];
  int unsigned adm_reserve[int unsigned];
  int unsigned plim[int unsigned];
  bit          plim_en[int unsigned];
  // MAC writes under traffic, per key in execution order, and each key's entry before them
  // A write executes in cycle cycle; a write of the learn engine or the aging sweeper, whose
  // cycle the model cannot know, somewhere from cycle to cycle_hi (uncertain).
  typedef struct {
    longint unsigned    cycle;
    longint unsigned    cycle_hi;
    ita_pkg::em_entry_t e;
  } mac_write_t;
  mac_write_t                mac_log[bit                           [59:0]] [$];
  ita_pkg::em_entry_t        mac_base[bit                          [59:0]];
  bit                        view_en;
  longint unsigned           view_cycle;
  // A lookup in a view met an uncertain write (view_uncertain); view_pick 0 takes every such
  // write as seen, 1 as not seen (the two predictions of an either-way frame).
  bit                        view_uncertain;
  bit                        view_pick;
  // Where each key sits in the MAC table (the places the register layer installed and those
  // the learn engine takes): 0 hash-0 table, 1 hash-1 table, 2 CAM, and the index
  int unsigned               slot_tbl[bit                          [59:0]];
  int unsigned               slot_idx[bit                          [59:0]];
  bit                 [59:0] slot_key[int unsigned][int unsigned];

  function new(ita_mdl_cfg c);
    cfg = c;
    reset();
  endfunction

  // Contents after the hardware init sweep (every table cleared) and the register reset
  // (ports enabled, largest frame of the configuration, router MAC 0, admission as above).
  function void reset();
    mac.delete();
    mac_log.delete();
    mac_base.delete();
    view_en    = 1'b0;
    view_cycle = 0;
    view_uncertain = 1'b0;
    view_pick = 1'b0;
    slot_tbl.delete();
    slot_idx.delete();
    slot_key.delete();
    vlan.delete();
    port.delete();
    foreach (pcp_map[i]) pcp_map[i] = 3'd0;
    foreach (dscp_map[i]) dscp_map[i] = 3'd0;
    router_mac = 48'h0;
    nhop.delete();
    group.delete();
    rep.delete();
    routes.delete();
    mir_port = 0;
    mir_queue = 0;
    trap_no_route = 1'b0;
    trap_ttl = 1'b0;
    trap_ipx = 1'b0;
    for (int unsigned q = 0; q < cfg.total_queues(); q++) begin
      adm_alpha[q]   = ADM_ALPHA_RESET;
      adm_reserve[q] = ADM_RESERVE_RESET;
    end
    for (int unsigned p = 0; p <= cfg.nports; p++) begin
      plim[p] = 0;
      plim_en[p] = 1'b0;
      rx_en[p] = 1'b1;
      tx_en[p] = 1'b1;
      max_len[p] = cfg.max_frame;
      port[p] = '{
          default_vid: 0,
          default_pri: 0,
          tc_src: TC_PORT,
          mirror: 0,
          egr_mirror: 0,
          learn_en: 0
      };
    end
  endfunction

  static function bit [59:0] mac_key(int unsigned vid, bit [47:0] m);
    return {12'(vid), m};
  endfunction

  function void set_mac(int unsigned vid, bit [47:0] m, ita_pkg::em_dest_kind_e kind,
                        int unsigned index, bit is_static = 1'b1);
    ita_pkg::em_entry_t e;
    e = '0;
    e.valid = 1'b1;
    e.is_static = is_static;
    e.key.vid = 12'(vid);
    e.key.mac = m;
    e.dest.kind = kind;
    e.dest.index = 10'(index);
    mac[mac_key(vid, m)] = e;
  endfunction

  // Records a write of entry e (its key names the entry) executed in core cycle c.
  function void log_mac(ita_pkg::em_entry_t e, longint unsigned c);
    bit [59:0] k;
    k = {e.key.vid, e.key.mac};
    if (!mac_log.exists(k)) mac_base[k] = mac.exists(k) ? mac[k] : '0;
    mac_log[k].push_back('{cycle: c, cycle_hi: c, e: e});
    mac[k] = e;
  endfunction

  // Records a write of entry e (its key names the entry) executed in some cycle from lo to hi.
  function void log_mac_range(ita_pkg::em_entry_t e, longint unsigned lo, longint unsigned hi);
    bit [59:0] k;
    k = {e.key.vid, e.key.mac};
    if (!mac_log.exists(k)) mac_base[k] = mac.exists(k) ? mac[k] : '0;
    mac_log[k].push_back('{cycle: lo, cycle_hi: hi, e: e});
    mac[k] = e;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Places in the MAC table (exact-match chapter, "Hash functions" and "Learning"): CRC-16 of
  // the 60-bit key {vid, mac} (key bit 59 first, initial remainder 0, not reflected),
  // polynomial 0x8BB7 for hash 0 and 0x755B for hash 1, folded to the bucket index width
  // (bucket bit i = XOR of remainder bits j, j mod width = i).
  // ---------------------------------------------------------------------------------------
  static function bit [15:0] crc16(bit [15:0] poly, bit [59:0] key);
    bit [15:0] c;
    c = '0;
    for (int i = 59; i >= 0; i--) begin
      bit fb;
      fb = c[15] ^ key[i];
      c  = {c[14:0], 1'b0};
      if (fb) c ^= poly;
    end
    return c;
  endfunction

  function int unsigned bucket(int unsigned h, bit [59:0] key);
    bit [15:0] c;
    bit [15:0] b;
    int unsigned bw;
    bw = ita_cfg_pkg::idx_w(cfg.mac_buckets);
    c  = crc16((h == 0) ? 16'h8BB7 : 16'h755B, key);
    b  = '0;
    for (int unsigned j = 0; j < 16; j++) b[j%bw] ^= c[j];
    return int'(b) & (cfg.mac_buckets - 1);
  endfunction

  // The first free place for key: the lowest free way of its bucket of hash 0, then of hash 1,
  // then the lowest free CAM slot; taken and recorded when found (ok = 0 when all are taken).
  function void place(bit [59:0] key, output int unsigned t, output int unsigned idx,
                      output bit ok);
    int unsigned b;
    ok = 1'b1;
    for (t = 0; t < 2; t++) begin
      b = bucket(t, key);
      for (int unsigned w = 0; w < cfg.mac_ways; w++) begin
        idx = b * cfg.mac_ways + w;
        if (!(slot_key.exists(t) && slot_key[t].exists(idx))) begin
          occupy(key, t, idx);
          return;
        end
      end
    end
    t = 2;
    for (idx = 0; idx < cfg.mac_cam; idx++) begin
      if (!(slot_key.exists(2) && slot_key[2].exists(idx))) begin
        occupy(key, 2, idx);
        return;
      end
    end
    ok = 1'b0;
  endfunction

  function void occupy(bit [59:0] key, int unsigned t, int unsigned idx);
    slot_tbl[key] = t;
    slot_idx[key] = idx;
    slot_key[t][idx] = key;
  endfunction

  function bit place_learn(bit [59:0] key);
    int unsigned t;
    int unsigned idx;
    bit ok;
    if (slot_tbl.exists(key)) return 1'b1;
    place(key, t, idx, ok);
    return ok;
  endfunction

  function void unplace(bit [59:0] key);
    if (!slot_tbl.exists(key)) return;
    slot_key[slot_tbl[key]].delete(slot_idx[key]);
    slot_tbl.delete(key);
    slot_idx.delete(key);
  endfunction

  // The exact-match engine stores dest.index in the bits a port id (CPU port included) or a
  // group index needs, the wider of the two (chapter "Exact-match engine", entry layout); the
  // bits above read 0 in a lookup result.
  function bit [9:0] stored_index(bit [9:0] i);
    int unsigned n;
    int unsigned w;
    n = (cfg.nports + 1 > cfg.cfg.NGROUPS) ? cfg.nports + 1 : cfg.cfg.NGROUPS;
    w = (n > 1) ? $clog2(n) : 1;
    return (w >= 10) ? i : (i & 10'((1 << w) - 1));
  endfunction

  function bit lookup_mac(int unsigned vid, bit [47:0] m, output ita_pkg::em_entry_t e);
    bit found;
    found = lookup_mac_raw(vid, m, e);
    e.dest.index = stored_index(e.dest.index);
    return found;
  endfunction

  local function bit lookup_mac_raw(int unsigned vid, bit [47:0] m, output ita_pkg::em_entry_t e);
    bit [59:0] k;
    k = mac_key(vid, m);
    if (view_en && mac_log.exists(k)) begin
      e = mac_base[k];
      foreach (mac_log[k][i]) begin
        if (mac_log[k][i].cycle_hi <= view_cycle) begin
          e = mac_log[k][i].e;
        end else if (mac_log[k][i].cycle <= view_cycle) begin
          view_uncertain = 1'b1;
          if (!view_pick) e = mac_log[k][i].e;
        end
      end
      if (e.valid) return 1'b1;
      e = '0;
      return 1'b0;
    end
    if (mac.exists(k) && mac[k].valid) begin
      e = mac[k];
      return 1'b1;
    end
    e = '0;
    return 1'b0;
  endfunction

  // Next hop, group and list entry as the init sweep leaves them: all zero (action drop,
  // group empty, list entry port 0 tagged VID 0).
  function nhop_t get_nhop(int unsigned i);
    nhop_t n;
    if (nhop.exists(i)) return nhop[i];
    n = '{
        port: 0,
        queue: 0,
        qsel: 0,
        action: NH_DROP,
        mirror: 0,
        copy_cpu: 0,
        vid: 0,
        untagged: 0,
        dmac: 0,
        smac: 0,
        smac_router: 0,
        label0: 0,
        label1: 0,
        mpls_op: ita_pkg::MOP_NONE,
        push2: 0,
        tc: 0,
        tc_set: 0,
        ttl: 0,
        ttl_set: 0,
        evid: 0,
        evid_en: 0,
        evid_untag: 0
    };
    return n;
  endfunction

  function group_t get_group(int unsigned i);
    if (group.exists(i)) return group[i];
    return '{base: 0, len: 0, excl_src: 0};
  endfunction

  function rep_t get_rep(int unsigned i);
    if (rep.exists(i)) return rep[i];
    return '{port: 0, untagged: 0, vid: 0, routed: 0, nhop: 0};
  endfunction

  // Longest-prefix match over the route list of a family (an independent implementation: a
  // scan of the prefixes, not the trie): hit and the next hop of the longest matching prefix.
  // With view_en, the route set of the lookup whose key is in cycle view_cycle: a route whose
  // addition or removal may or may not be seen sets view_uncertain and counts as seen when
  // view_pick is 0.
  function bit route_in(route_t r);
    bit in;
    if (!view_en) return r.del_lo == '1;
    in = 1'b1;
    if (r.add_hi > view_cycle) begin
      if (r.add_lo > view_cycle) in = 1'b0;
      else begin
        view_uncertain = 1'b1;
        in = !view_pick;
      end
    end
    if (in && r.del_lo <= view_cycle) begin
      if (r.del_hi <= view_cycle) in = 1'b0;
      else begin
        view_uncertain = 1'b1;
        in = view_pick;
      end
    end
    return in;
  endfunction

  function bit lpm(int unsigned family, bit [63:0] key, output int unsigned nh);
    int best;
    best = -1;
    nh   = 0;
    foreach (routes[i]) begin
      bit [63:0] m;
      if (routes[i].family != family) continue;
      if (!route_in(routes[i])) continue;
      m = (routes[i].len == 0) ? 64'd0 : ~64'd0 << (64 - routes[i].len);
      if ((key & m) != (routes[i].prefix & m)) continue;
      if (int'(routes[i].len) > best) begin
        best = routes[i].len;
        nh   = routes[i].nhop;
      end
    end
    return best >= 0;
  endfunction

  // A change of the route set under traffic, waiting for its commit (the root write): its
  // window is set by commit_pending() when the environment sees that write's request.
  localparam longint unsigned PENDING = 64'hffff_ffff_ffff_fffe;

  // Every pending addition and removal takes the commit window lo to hi.
  function int unsigned commit_pending(longint unsigned lo, longint unsigned hi);
    int unsigned n;
    n = 0;
    foreach (routes[i]) begin
      if (routes[i].add_lo == PENDING) begin
        routes[i].add_lo = lo;
        routes[i].add_hi = hi;
        n++;
      end
      if (routes[i].del_lo == PENDING) begin
        routes[i].del_lo = lo;
        routes[i].del_hi = hi;
        n++;
      end
    end
    return n;
  endfunction

  // Adds a route (before traffic, or under traffic with its commit window lo to hi).
  function void add_route(int unsigned family, bit [63:0] prefix, int unsigned len, int unsigned nh,
                          longint unsigned lo = 0, longint unsigned hi = 0);
    bit [63:0] m;
    m = (len == 0) ? 64'd0 : ~64'd0 << (64 - len);
    routes.push_back('{family: family, prefix: prefix & m, len: len, nhop: nh, add_lo: lo,
                     add_hi: hi, del_lo: '1, del_hi: '1});
  endfunction

  // Removes the route family/prefix/len that is in the set (commit window lo to hi).
  function void del_route(int unsigned family, bit [63:0] prefix, int unsigned len,
                          longint unsigned lo = 0, longint unsigned hi = 0);
    bit [63:0] m;
    m = (len == 0) ? 64'd0 : ~64'd0 << (64 - len);
    foreach (routes[i]) begin
      if (routes[i].family == family && routes[i].len == len && routes[i].del_lo == '1 &&
          (routes[i].prefix & m) == (prefix & m)) begin
        routes[i].del_lo = lo;
        routes[i].del_hi = hi;
        return;
      end
    end
  endfunction

  // The routes in the set now (not removed), of one family.
  function void live_routes(int unsigned family, ref route_t r[$]);
    r.delete();
    foreach (routes[i])
    if (routes[i].family == family && routes[i].del_lo == '1) r.push_back(routes[i]);
  endfunction

  function void set_vlan(int unsigned vid, vlan_t v);
    vlan[vid] = v;
  endfunction

  function bit get_vlan(int unsigned vid, output vlan_t v);
    if (vid >= cfg.vlans || !vlan.exists(vid) || !vlan[vid].valid) begin
      v = '{valid: 0, member: 0, untagged: 0, flood_group: 0, learn_en: 0, route_en: 0};
      return 1'b0;
    end
    v = vlan[vid];
    return 1'b1;
  endfunction
endclass : ita_mdl_tables
