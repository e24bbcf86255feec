// ita_mdl_resolver: reference action resolution of one parsed frame (the specification, action
// resolver: ingress VLAN, VLAN table, router-MAC check, traffic class, exact-match results,
// written precedence of drop, trap and forward, drop and trap reason codes).
//
// Precedence, first match wins (the written precedence of the action resolver chapter):
//   1. malformed frame                                   DROP_MALFORMED
//   2. inject header out of range (port above the CPU port, directed queue at or above the
//      queues per port, mode 3)                          DROP_INJECT_HEADER
//   3. directed inject: to the inject port and queue, no lookups (TRAP_INJECT_DIRECTED and
//      the trap header when the port is the CPU port)
//   4. VLAN at or above the table size, or not valid     DROP_UNKNOWN_VLAN
//   5. ingress port not a member of the VLAN             DROP_VLAN_FILTER
//   6. source entry with the discard action              DROP_SRC_DISCARD
//   7. reserved multicast destination 01-80-C2-00-00-0x  trap TRAP_RESERVED_MC
//   8. router MAC on a routing VLAN with an IP header    DROP_NO_ROUTE (no prefix engine)
//   9. router MAC on a routing VLAN without IP           trap TRAP_ROUTER_MAC
//  10. destination entry: discard                        DROP_DISCARD_ENTRY
//  11.                    trap                           trap TRAP_EM_ENTRY
//  12.                    port equal to the ingress port DROP_SAME_PORT
//  13.                    port                           forward (trap header to the CPU port)
//  14.                    group                          group
//  15. destination missed, broadcast or multicast        the VLAN's flood group
//  final: a group, or a mirror copy of rows 13 to 15     DROP_EMPTY_GROUP (no replicator)
// Trapped frames go to queue 0 of the CPU port with the trap header.
// Traffic class: the frame's priority (the outer tag's PCP where the port trusts PCP or DSCP
// and the frame is tagged, else the port's default priority) through the PCP map, or, where
// the port trusts DSCP and the frame has an IP header, its DSCP through the DSCP map. The
// queue is the traffic class clipped to the queues of a port.
// row: the precedence row that decided the last resolve() (ROW_*; rows 13 to 15 with the
// mirror flag end in the final step, ROW_MIRROR for row 13; a forward to the CPU port through
// a port entry is ROW_FORWARD_CPU). The tests count the rows their frames reached.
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
    ROW_ROUTED        = 8,
    ROW_ROUTER_MAC    = 9,
    ROW_DISCARD_ENTRY = 10,
    ROW_TRAP_ENTRY    = 11,
    ROW_SAME_PORT     = 12,
    ROW_FORWARD       = 13,
    ROW_GROUP         = 14,
    ROW_FLOOD         = 15,
    ROW_MIRROR        = 16,
    ROW_FORWARD_CPU   = 17
  } row_e;
  localparam int unsigned NUM_ROWS = 18;

  ita_mdl_cfg    cfg;
  ita_mdl_tables tbl;
  row_e          row;

  function new(ita_mdl_cfg c, ita_mdl_tables t);
    cfg = c;
    tbl = t;
    row = ROW_NONE;
  endfunction

  function int unsigned tc_to_queue(bit [2:0] tc);
    return (int'(tc) < cfg.nqueues) ? int'(tc) : cfg.nqueues - 1;
  endfunction

  function bit [2:0] traffic_class(const ref ita_pkg::parse_result_t pr, input int unsigned src);
    ita_mdl_tables::port_t pc;
    bit [2:0] pri;
    pc  = tbl.port[src];
    pri = pc.default_pri;
    if (pc.tc_src != ita_mdl_tables::TC_PORT && pr.present[ita_pkg::HDR_VLAN0])
      pri = pr.vlan0_tci[15:13];
    if (pc.tc_src == ita_mdl_tables::TC_DSCP &&
        (pr.present[ita_pkg::HDR_IPV4] || pr.present[ita_pkg::HDR_IPV6]))
      return tbl.dscp_map[pr.dscp];
    return tbl.pcp_map[pri];
  endfunction

  static function bit is_reserved_mc(bit [47:0] da);
    return da[47:4] == 44'h0180_c200_000;
  endfunction

  // Ingress VLAN: the outer tag's VID when tagged with a VID other than 0, else the default.
  function int unsigned ingress_vid(const ref ita_pkg::parse_result_t pr, input int unsigned src);
    if (pr.present[ita_pkg::HDR_VLAN0] && pr.vlan0_tci[11:0] != 12'd0) return pr.vlan0_tci[11:0];
    return tbl.port[src].default_vid;
  endfunction

  function ita_pkg::pkt_desc_t resolve(const ref ita_pkg::parse_result_t pr,
                                       input ita_pkg::sop_meta_t meta);
    ita_pkg::pkt_desc_t d;
    int unsigned src;
    int unsigned vid;
    ita_mdl_tables::vlan_t v;
    ita_pkg::em_entry_t da_e;
    ita_pkg::em_entry_t sa_e;
    bit da_hit;
    bit sa_hit;
    bit is_ip;
    row = ROW_NONE;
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
    is_ip = pr.present[ita_pkg::HDR_IPV4] || pr.present[ita_pkg::HDR_IPV6];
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
    d.tc  = traffic_class(pr, src);
    vid   = ingress_vid(pr, src);
    d.vid = 12'(vid);
    // 4., 5. VLAN
    row   = ROW_UNKNOWN_VLAN;
    if (!tbl.get_vlan(vid, v)) return drop(d, ita_pkg::DROP_UNKNOWN_VLAN);
    row = ROW_VLAN_FILTER;
    if (!v.member[src]) return drop(d, ita_pkg::DROP_VLAN_FILTER);
    // 6. source discard
    sa_hit = tbl.lookup_mac(vid, pr.mac_sa, sa_e);
    row = ROW_SRC_DISCARD;
    if (sa_hit && sa_e.dest.kind == ita_pkg::EMD_DISCARD) return drop(d, ita_pkg::DROP_SRC_DISCARD);
    // 7. reserved multicast
    row = ROW_RESERVED_MC;
    if (is_reserved_mc(pr.mac_da)) return trap(d, ita_pkg::TRAP_RESERVED_MC);
    // 8., 9. router MAC
    if (v.route_en && pr.mac_da == tbl.router_mac) begin
      row = ROW_ROUTED;
      if (is_ip) return drop(d, ita_pkg::DROP_NO_ROUTE);
      row = ROW_ROUTER_MAC;
      return trap(d, ita_pkg::TRAP_ROUTER_MAC);
    end
    // 10. to 14. destination entry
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
          row = ROW_SAME_PORT;
          if (int'(da_e.dest.index) == src) return drop(d, ita_pkg::DROP_SAME_PORT);
          row = ROW_MIRROR;
          if (tbl.port[src].mirror) return drop(d, ita_pkg::DROP_EMPTY_GROUP);
          row = (int'(da_e.dest.index) == cfg.cpu_port) ? ROW_FORWARD_CPU : ROW_FORWARD;
          d.action = ita_pkg::ACT_FORWARD;
          d.dst_port = 4'(da_e.dest.index);
          d.dst_queue = 3'(tc_to_queue(d.tc));
          d.rw.trap_hdr = (int'(da_e.dest.index) == cfg.cpu_port);
          return d;
        end
        default: begin
          row = ROW_GROUP;
          d.group = da_e.dest.index;
          return drop(d, ita_pkg::DROP_EMPTY_GROUP);
        end
      endcase
    end
    // 15. flood
    row = ROW_FLOOD;
    d.group = 10'(v.flood_group);
    return drop(d, ita_pkg::DROP_EMPTY_GROUP);
  endfunction

  static function ita_pkg::pkt_desc_t drop(ita_pkg::pkt_desc_t d, ita_pkg::drop_reason_e r);
    d.action = ita_pkg::ACT_DROP;
    d.drop_reason = r;
    return d;
  endfunction

  function ita_pkg::pkt_desc_t trap(ita_pkg::pkt_desc_t d, ita_pkg::trap_reason_e r);
    d.action = ita_pkg::ACT_FORWARD;
    d.dst_port = 4'(cfg.cpu_port);
    d.dst_queue = 3'd0;
    d.trap_reason = r;
    d.rw.trap_hdr = 1'b1;
    return d;
  endfunction
endclass : ita_mdl_resolver
