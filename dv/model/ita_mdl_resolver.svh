// ita_mdl_resolver: reference action resolution of one parsed frame (the action resolver
// chapter: ingress VLAN, VLAN table, router-MAC check, traffic class, exact-match results,
// prefix lookup and next hop, multicast groups, mirror and copy-to-CPU, the written
// precedence, drop and trap reason codes).
//
// Precedence, first match wins (the chapter's table, rows 1 to 22); a routed frame is one to
// the router MAC on a VLAN with routing enabled with an MPLS label, an IPv4 or an IPv6 header:
//   1 malformed DROP_MALFORMED; 2 inject header DROP_INJECT_HEADER; 3 directed inject;
//   4 unknown VLAN; 5 VLAN filter; 6 source discard; 7 reserved multicast trap;
//   8 routed, no route (trap or drop by the configuration); 9 next hop trap TRAP_ROUTE;
//   10 next hop drop DROP_NEXT_HOP; 11 IP exception (options, fragment; trap or drop);
//   12 TTL or hop limit (MPLS: label TTL) at or below 1 (trap or drop); 13 routed forward;
//   14 router MAC without MPLS or IP: trap TRAP_ROUTER_MAC; 15 discard entry; 16 trap entry;
//   17 same port; 18 known unicast; 19 group entry, empty list DROP_EMPTY_GROUP; 20 group;
//   21 miss, empty flood group DROP_EMPTY_GROUP; 22 flood.
// Mirror requests: ingress mirror of the ingress port, egress mirror of the unicast
// destination port (rows 13, 18), the destination entry's mirror flag (rows 18, 20), the next
// hop's (row 13); copy-to-CPU: the entry's flag (rows 18, 20), the next hop's (row 13). A
// drop or a trap carries neither; a unicast to the CPU port carries no copy; a group carries
// both as requested; a directed inject neither.
// Trapped frames go to queue 0 of the CPU port with the trap header. Traffic class: the
// frame's priority (the outer tag's PCP where the port trusts PCP or DSCP and the frame is
// tagged, else the port's default priority) through the PCP map, or, where the port trusts
// DSCP and the frame has an IP header, its DSCP through the DSCP map. The queue is the
// traffic class clipped to the queues of a port; a routed frame takes the next hop's queue
// when its queue select is set.
// After resolve(): row (ROW_*, the precedence row that decided; ROW_MIRROR and ROW_COPY mark
// a row-18 forward with a mirror or a copy request, ROW_FORWARD_CPU a row-18 forward to the
// CPU port), and the source lookup as seen (sa_hit, sa_e) with the learning fold (learn).
class ita_mdl_resolver;
  typedef enum int unsigned {
    ROW_NONE          = 0,
    ROW_MALFORMED     = 1,
    ROW_INJECT_HEADER = 2,
    ROW_DIRECTED      = 3,
    ROW_UNKNOWN_VLAN  = 4,
    ROW_VLAN_FILTER   = 5,
    ROW_SRC_DISCARD   = 6,
    ROW_RESERVED_MC   = 7,
    ROW_NO_ROUTE      = 8,
    ROW_NH_TRAP       = 9,
    ROW_NH_DROP       = 10,
    ROW_IP_EXCEPTION  = 11,
    ROW_TTL           = 12,
    ROW_ROUTED        = 13,
    ROW_ROUTER_MAC    = 14,
    ROW_DISCARD_ENTRY = 15,
    ROW_TRAP_ENTRY    = 16,
    ROW_SAME_PORT     = 17,
    ROW_FORWARD       = 18,
    ROW_EMPTY_GROUP   = 19,
    ROW_GROUP         = 20,
    ROW_EMPTY_FLOOD   = 21,
    ROW_FLOOD         = 22,
    ROW_MIRROR        = 23,
    ROW_COPY          = 24,
    ROW_FORWARD_CPU   = 25
  } row_e;
  localparam int unsigned NUM_ROWS = 26;

  ita_mdl_cfg         cfg;
  ita_mdl_tables      tbl;
  row_e               row;
  // Source lookup of the last resolve(): whether it was made, its result, the learning fold
  bit                 sa_lkp;
  bit                 sa_hit;
  ita_pkg::em_entry_t sa_e;
  bit                 learn;
  int unsigned        vid_seen;

  function new(ita_mdl_cfg c, ita_mdl_tables t);
    cfg = c;
    tbl = t;
    row = ROW_NONE;
  endfunction

  function int unsigned tc_to_queue(bit [2:0] tc);
    return (int'(tc) < cfg.nqueues) ? int'(tc) : cfg.nqueues - 1;
  endfunction

  function bit [2:0] frame_pri(const ref ita_pkg::parse_result_t pr, input int unsigned src);
    ita_mdl_tables::port_t pc;
    pc = tbl.port[src];
    if (pc.tc_src != ita_mdl_tables::TC_PORT && pr.present[ita_pkg::HDR_VLAN0])
      return pr.vlan0_tci[15:13];
    return pc.default_pri;
  endfunction

  function bit [2:0] traffic_class(const ref ita_pkg::parse_result_t pr, input int unsigned src);
    ita_mdl_tables::port_t pc;
    pc = tbl.port[src];
    if (pc.tc_src == ita_mdl_tables::TC_DSCP &&
        (pr.present[ita_pkg::HDR_IPV4] || pr.present[ita_pkg::HDR_IPV6]))
      return tbl.dscp_map[pr.dscp];
    return tbl.pcp_map[frame_pri(pr, src)];
  endfunction

  static function bit is_reserved_mc(bit [47:0] da);
    return da[47:4] == 44'h0180_c200_000;
  endfunction

  // Ingress VLAN: the outer tag's VID when tagged with a VID other than 0, else the default.
  function int unsigned ingress_vid(const ref ita_pkg::parse_result_t pr, input int unsigned src);
    if (pr.present[ita_pkg::HDR_VLAN0] && pr.vlan0_tci[11:0] != 12'd0) return pr.vlan0_tci[11:0];
    return tbl.port[src].default_vid;
  endfunction

  // IP exception of a routed IP frame: IPv4 options (the header is not 20 bytes, from the
  // offsets as the chapter states), or a fragment.
  static function bit ip_exception(const ref ita_pkg::parse_result_t pr);
    if (pr.fragmented) return 1'b1;
    if (pr.present[ita_pkg::HDR_IPV4]) begin
      if (pr.present[ita_pkg::HDR_TCP] || pr.present[ita_pkg::HDR_UDP])
        return (int'(pr.off.l4) - int'(pr.off.l3)) != 20;
      if (pr.present[ita_pkg::HDR_PAYLOAD]) return (int'(pr.off.payload) - int'(pr.off.l3)) != 20;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function ita_pkg::pkt_desc_t resolve(const ref ita_pkg::parse_result_t pr,
                                       input ita_pkg::sop_meta_t meta);
    ita_pkg::pkt_desc_t d;
    int unsigned src;
    int unsigned vid;
    ita_mdl_tables::vlan_t v;
    ita_pkg::em_entry_t da_e;
    bit da_hit;
    bit has_mpls;
    bit is_ip;
    bit routed;
    row = ROW_NONE;
    sa_lkp = 1'b0;
    sa_hit = 1'b0;
    sa_e = '0;
    learn = 1'b0;
    d = '0;
    d.action = ita_pkg::ACT_DROP;
    d.drop_reason = ita_pkg::DROP_NONE;
    d.trap_reason = ita_pkg::TRAP_NONE;
    d.present = pr.present;
    d.off = pr.off;
    d.len = meta.len;
    d.trace = meta.trace;
    d.trace_id = meta.trace_id;
    d.ts = meta.ts;
    src = (meta.inj_mode == ita_pkg::INJ_PIPELINE) ? int'(meta.inj_port) : int'(meta.src_port);
    d.src_port = 4'(src);
    has_mpls = pr.present[ita_pkg::HDR_MPLS0];
    is_ip = pr.present[ita_pkg::HDR_IPV4] || pr.present[ita_pkg::HDR_IPV6];
    // Every descriptor carries the ingress VID and the traffic class (the chapter's
    // "Descriptor fields"), also one that a row before the VLAN checks drops or directs.
    d.tc = traffic_class(pr, src);
    d.vid = 12'(ingress_vid(pr, src));
    d.prio_tag = pr.present[ita_pkg::HDR_VLAN0] && (pr.vlan0_tci[11:0] == 12'd0);
    // 1. malformed
    row = ROW_MALFORMED;
    if (pr.malformed) return drop(d, ita_pkg::DROP_MALFORMED);
    // 2. inject header
    if ((meta.inj_mode != ita_pkg::INJ_NONE && meta.inj_port > cfg.cpu_port) ||
        (meta.inj_mode == ita_pkg::INJ_DIRECTED && meta.inj_queue >= cfg.nqueues) ||
        (int'(meta.inj_mode) == 3)) begin
      row = ROW_INJECT_HEADER;
      return drop(d, ita_pkg::DROP_INJECT_HEADER);
    end
    // 3. directed inject
    if (meta.inj_mode == ita_pkg::INJ_DIRECTED) begin
      row = ROW_DIRECTED;
      d.action = ita_pkg::ACT_FORWARD;
      d.dst_port = meta.inj_port;
      d.dst_queue = meta.inj_queue;
      if (meta.inj_port == cfg.cpu_port) begin
        d.trap_reason = ita_pkg::TRAP_INJECT_DIRECTED;
        d.rw.trap_hdr = 1'b1;
      end
      return d;
    end
    d.rw.vlan_pcp = frame_pri(pr, src);
    vid = ingress_vid(pr, src);
    vid_seen = vid;
    d.rw.vlan_vid = 12'(vid);
    d.dst_queue = 3'(tc_to_queue(d.tc));
    // 4., 5. VLAN
    row = ROW_UNKNOWN_VLAN;
    if (!tbl.get_vlan(vid, v)) return drop(d, ita_pkg::DROP_UNKNOWN_VLAN);
    row = ROW_VLAN_FILTER;
    if (!v.member[src]) return drop(d, ita_pkg::DROP_VLAN_FILTER);
    // 6. source discard; the learning fold of the VLAN's and the port's enables
    learn = v.learn_en && tbl.port[src].learn_en;
    sa_lkp = 1'b1;
    sa_hit = tbl.lookup_mac(vid, pr.mac_sa, sa_e);
    row = ROW_SRC_DISCARD;
    if (sa_hit && sa_e.dest.kind == ita_pkg::EMD_DISCARD) return drop(d, ita_pkg::DROP_SRC_DISCARD);
    // 7. reserved multicast
    row = ROW_RESERVED_MC;
    if (is_reserved_mc(pr.mac_da)) return trap(d, ita_pkg::TRAP_RESERVED_MC);
    // 8. to 13. routed frame
    routed = v.route_en && pr.mac_da == tbl.router_mac && (has_mpls || is_ip);
    if (routed) return route(d, pr, src, has_mpls);
    // 14. router MAC without MPLS or IP
    if (v.route_en && pr.mac_da == tbl.router_mac) begin
      row = ROW_ROUTER_MAC;
      return trap(d, ita_pkg::TRAP_ROUTER_MAC);
    end
    // 15. to 20. destination entry
    da_hit = tbl.lookup_mac(vid, pr.mac_da, da_e);
    if (da_hit) begin
      case (da_e.dest.kind)
        ita_pkg::EMD_DISCARD: begin
          row = ROW_DISCARD_ENTRY;
          return drop(d, ita_pkg::DROP_DISCARD_ENTRY);
        end
        ita_pkg::EMD_TRAP: begin
          row = ROW_TRAP_ENTRY;
          return trap(d, ita_pkg::TRAP_EM_ENTRY);
        end
        ita_pkg::EMD_PORT: begin
          int unsigned dp;
          dp  = da_e.dest.index;
          row = ROW_SAME_PORT;
          if (dp == src) return drop(d, ita_pkg::DROP_SAME_PORT);
          row = ROW_FORWARD;
          d.action = ita_pkg::ACT_FORWARD;
          d.dst_port = 4'(dp);
          d.rw.vlan_op = ita_pkg::egress_vlan_op(pr.present[ita_pkg::HDR_VLAN0], pr.vlan0_tci[11:0],
                                                 v.untagged[dp]);
          req_copies(d, tbl.port[src].mirror || tbl.port[dp].egr_mirror || da_e.mirror,
                     da_e.copy_cpu);
          if (dp == cfg.cpu_port) begin
            row = ROW_FORWARD_CPU;
            d.rw.trap_hdr = 1'b1;
            d.rw.vlan_op = ita_pkg::VOP_NONE;
          end else if (d.mirror) begin
            row = ROW_MIRROR;
          end else if (d.copy_cpu) begin
            row = ROW_COPY;
          end
          return d;
        end
        default: begin
          ita_mdl_tables::group_t g;
          g   = tbl.get_group(da_e.dest.index);
          row = ROW_EMPTY_GROUP;
          if (g.len == 0) return drop(d, ita_pkg::DROP_EMPTY_GROUP);
          row = ROW_GROUP;
          d.group = da_e.dest.index;
          return group(d, g, tbl.port[src].mirror || da_e.mirror, da_e.copy_cpu);
        end
      endcase
    end
    // 21., 22. flood
    begin
      ita_mdl_tables::group_t g;
      g   = tbl.get_group(v.flood_group);
      row = ROW_EMPTY_FLOOD;
      if (g.len == 0) return drop(d, ita_pkg::DROP_EMPTY_GROUP);
      row = ROW_FLOOD;
      d.group = 10'(v.flood_group);
      return group(d, g, tbl.port[src].mirror, 1'b0);
    end
  endfunction

  // Rows 8 to 13 of a routed frame: the family and key, the longest-prefix match, the next
  // hop's action, the IP exception, the TTL, then the forward.
  local function ita_pkg::pkt_desc_t route(ita_pkg::pkt_desc_t d,
                                           const ref ita_pkg::parse_result_t pr,
                                           input int unsigned src, input bit has_mpls);
    int unsigned fam;
    bit [63:0] key;
    bit [7:0] ttl;
    int unsigned nh;
    ita_mdl_tables::nhop_t n;
    if (has_mpls) begin
      fam = ita_pkg::LPM_MPLS;
      key = {pr.mpls0[31:12], 44'd0};
      ttl = pr.mpls0[7:0];
    end else if (pr.present[ita_pkg::HDR_IPV4]) begin
      fam = ita_pkg::LPM_IPV4;
      key = {pr.ip_dst[31:0], 32'd0};
      ttl = pr.ttl;
    end else begin
      fam = ita_pkg::LPM_IPV6;
      key = pr.ip_dst[127:64];
      ttl = pr.ttl;
    end
    row = ROW_NO_ROUTE;
    if (!tbl.lpm(fam, key, nh)) begin
      if (tbl.trap_no_route) return trap(d, ita_pkg::TRAP_NO_ROUTE);
      return drop(d, ita_pkg::DROP_NO_ROUTE);
    end
    n   = tbl.get_nhop(nh);
    row = ROW_NH_TRAP;
    if (n.action == ita_mdl_tables::NH_TRAP) return trap(d, ita_pkg::TRAP_ROUTE);
    row = ROW_NH_DROP;
    if (n.action != ita_mdl_tables::NH_FORWARD) return drop(d, ita_pkg::DROP_NEXT_HOP);
    row = ROW_IP_EXCEPTION;
    if (!has_mpls && ip_exception(pr)) begin
      if (tbl.trap_ipx) return trap(d, ita_pkg::TRAP_IP_EXCEPTION);
      return drop(d, ita_pkg::DROP_IP_EXCEPTION);
    end
    row = ROW_TTL;
    if (ttl <= 8'd1) begin
      if (tbl.trap_ttl) return trap(d, ita_pkg::TRAP_TTL_EXPIRED);
      return drop(d, ita_pkg::DROP_TTL_EXPIRED);
    end
    row = ROW_ROUTED;
    d.action = ita_pkg::ACT_FORWARD;
    d.dst_port = 4'(n.port);
    if (n.qsel) d.dst_queue = 3'(n.queue);
    d.rw.routed = 1'b1;
    d.rw.nhop = ita_pkg::nhop_t'(nh);
    d.rw.vlan_vid = 12'(n.vid);
    if (pr.present[ita_pkg::HDR_VLAN0])
      d.rw.vlan_op = n.untagged ? ita_pkg::VOP_POP : ita_pkg::VOP_REWRITE;
    else d.rw.vlan_op = n.untagged ? ita_pkg::VOP_NONE : ita_pkg::VOP_PUSH;
    req_copies(d, tbl.port[src].mirror || tbl.port[n.port].egr_mirror || n.mirror, n.copy_cpu);
    if (n.port == cfg.cpu_port) d.rw.trap_hdr = 1'b1;
    return d;
  endfunction

  // Mirror and copy-to-CPU requests of a unicast forward (none to the CPU port itself).
  local function void req_copies(ref ita_pkg::pkt_desc_t d, input bit mir, input bit cpy);
    d.mirror = mir;
    if (mir) begin
      d.mir_port  = 4'(tbl.mir_port);
      d.mir_queue = 3'(tbl.mir_queue);
    end
    if (cpy && int'(d.dst_port) != cfg.cpu_port) begin
      d.copy_cpu    = 1'b1;
      d.trap_reason = ita_pkg::TRAP_COPY;
    end
  endfunction

  local function ita_pkg::pkt_desc_t group(ita_pkg::pkt_desc_t d, ita_mdl_tables::group_t g,
                                           bit mir, bit cpy);
    d.action   = ita_pkg::ACT_GROUP;
    d.rep_base = ita_pkg::rep_idx_t'(g.base);
    d.rep_len  = 13'(g.len);
    d.excl_src = g.excl_src;
    d.mirror   = mir;
    if (mir) begin
      d.mir_port  = 4'(tbl.mir_port);
      d.mir_queue = 3'(tbl.mir_queue);
    end
    if (cpy) begin
      d.copy_cpu    = 1'b1;
      d.trap_reason = ita_pkg::TRAP_COPY;
    end
    return d;
  endfunction

  function ita_pkg::pkt_desc_t drop(ita_pkg::pkt_desc_t d, ita_pkg::drop_reason_e r);
    d.action = ita_pkg::ACT_DROP;
    d.drop_reason = r;
    d.mirror = 1'b0;
    d.copy_cpu = 1'b0;
    d.rw = '0;
    return d;
  endfunction

  function ita_pkg::pkt_desc_t trap(ita_pkg::pkt_desc_t d, ita_pkg::trap_reason_e r);
    d.action = ita_pkg::ACT_FORWARD;
    d.dst_port = 4'(cfg.cpu_port);
    d.dst_queue = 3'd0;
    d.trap_reason = r;
    d.mirror = 1'b0;
    d.copy_cpu = 1'b0;
    d.rw.routed = 1'b0;
    d.rw.nhop = '0;
    d.rw.vlan_op = ita_pkg::VOP_NONE;
    d.rw.trap_hdr = 1'b1;
    return d;
  endfunction
endclass : ita_mdl_resolver
