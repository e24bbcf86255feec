// ita_rsv_resolve: precedence of drop, trap, copy-to-CPU, mirror and forward for one packet.
//
// Function: combinational. From the packet record of the resolver pipeline (with both
// exact-match results and the prefix-match result), the next-hop entry, the group entry, the
// configuration entry and the egress mirror bits, builds the packet descriptor by the written
// precedence of the specification chapter "Action resolver (RSV)" (first matching row wins):
//   malformed drop > bad inject header drop > directed inject > unknown VLAN drop >
//   VLAN ingress filter drop > source discard drop > reserved multicast trap >
//   routed: no route > next-hop trap > next-hop drop > IP exception > TTL expired > forward >
//   router MAC without MPLS or IP trap > discard entry drop > trap entry > same port drop >
//   known unicast forward > group (empty: drop) > flood (empty: drop).
// A drop carries no mirror and no copy; a trap carries neither; a forward or group carries
// the mirror and copy-to-CPU requests of its sources. Trapped frames go to the CPU port,
// queue 0, with the trap header.
// Latency: none (combinational); the resolver registers the result.
// Handshakes: none.
module ita_rsv_resolve
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_rsv_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  rsv_pkt_t                  i_pkt,
    input  rsv_nhop_t                 i_nhop,        // valid when i_pkt.lpm_hit
    input  rsv_group_t                i_group,       // of the frame's group (i_pkt.lkp)
    input  rsv_config_t               i_cfg,
    input  logic        [MAX_PORTS:0] i_egr_mirror,  // port table's egress mirror bits
    output pkt_desc_t                 o_desc
);

  localparam port_t CPU_PORT = port_t'(cpu_port(CFG));

  // Descriptor outcomes, in precedence order (the decision below follows this order).
  typedef enum logic [4:0] {
    OUT_MALFORMED,
    OUT_INJ_BAD,
    OUT_DIRECTED,
    OUT_UNKNOWN_VLAN,
    OUT_FILTER,
    OUT_SRC_DISCARD,
    OUT_RSVD_MC,
    OUT_NO_ROUTE,
    OUT_NH_TRAP,
    OUT_NH_DROP,
    OUT_IP_EXC,
    OUT_TTL,
    OUT_ROUTE,
    OUT_ROUTER_TRAP,
    OUT_DISCARD,
    OUT_EM_TRAP,
    OUT_SAME_PORT,
    OUT_UNICAST,
    OUT_GROUP,
    OUT_FLOOD
  } outcome_e;

  outcome_e   outcome;
  port_t      dst_port;
  logic       dst_untagged;
  logic       l3_routed;
  em_result_t dst;
  em_result_t src;

  assign dst       = i_pkt.dst;
  assign src       = i_pkt.src;
  assign dst_port  = port_t'(dst.dest.index);
  assign l3_routed = i_pkt.routed && i_pkt.l3;

  always_comb begin
    if (i_pkt.malformed) begin
      outcome = OUT_MALFORMED;
    end else if (i_pkt.inj_bad) begin
      outcome = OUT_INJ_BAD;
    end else if (i_pkt.directed) begin
      outcome = OUT_DIRECTED;
    end else if (i_pkt.unknown_vlan) begin
      outcome = OUT_UNKNOWN_VLAN;
    end else if (i_pkt.filtered) begin
      outcome = OUT_FILTER;
    end else if (src.hit && src.dest.kind == EMD_DISCARD) begin
      outcome = OUT_SRC_DISCARD;
    end else if (i_pkt.rsvd_mc) begin
      outcome = OUT_RSVD_MC;
    end else if (l3_routed && !i_pkt.lpm_hit) begin
      outcome = OUT_NO_ROUTE;
    end else if (l3_routed && i_nhop.action == NH_TRAP) begin
      outcome = OUT_NH_TRAP;
    end else if (l3_routed && i_nhop.action != NH_FORWARD) begin
      outcome = OUT_NH_DROP;
    end else if (l3_routed && i_pkt.fam_ip && i_pkt.ip_exc) begin
      outcome = OUT_IP_EXC;
    end else if (l3_routed && i_pkt.ttl_expired) begin
      outcome = OUT_TTL;
    end else if (l3_routed) begin
      outcome = OUT_ROUTE;
    end else if (i_pkt.routed) begin
      outcome = OUT_ROUTER_TRAP;
    end else if (dst.hit && dst.dest.kind == EMD_DISCARD) begin
      outcome = OUT_DISCARD;
    end else if (dst.hit && dst.dest.kind == EMD_TRAP) begin
      outcome = OUT_EM_TRAP;
    end else if (dst.hit && dst.dest.kind == EMD_PORT && dst_port == i_pkt.ing_port) begin
      outcome = OUT_SAME_PORT;
    end else if (dst.hit && dst.dest.kind == EMD_PORT) begin
      outcome = OUT_UNICAST;
    end else if (dst.hit) begin
      outcome = OUT_GROUP;
    end else begin
      outcome = OUT_FLOOD;
    end
  end

  // Egress tagging of a known unicast frame from the VLAN's untagged set.
  assign dst_untagged = i_pkt.untagged[dst_port];

  // Outer-tag operation of a routed frame: the egress tag always carries the next hop's VID.
  function automatic vlan_op_e routed_vlan_op(logic has_tag, logic egress_untagged);
    if (has_tag) begin
      return egress_untagged ? VOP_POP : VOP_REWRITE;
    end
    return egress_untagged ? VOP_NONE : VOP_PUSH;
  endfunction

  // Drop, trap and trap reason per outcome.
  logic         is_drop;
  logic         is_trap;
  drop_reason_e drop_rsn;
  trap_reason_e trap_rsn;

  always_comb begin
    is_drop  = 1'b0;
    is_trap  = 1'b0;
    drop_rsn = DROP_NONE;
    trap_rsn = TRAP_NONE;
    case (outcome)
      OUT_MALFORMED:    drop_rsn = DROP_MALFORMED;
      OUT_INJ_BAD:      drop_rsn = DROP_INJECT_HEADER;
      OUT_UNKNOWN_VLAN: drop_rsn = DROP_UNKNOWN_VLAN;
      OUT_FILTER:       drop_rsn = DROP_VLAN_FILTER;
      OUT_SRC_DISCARD:  drop_rsn = DROP_SRC_DISCARD;
      OUT_RSVD_MC:      trap_rsn = TRAP_RESERVED_MC;
      OUT_NO_ROUTE: begin
        trap_rsn = i_cfg.no_route_trap ? TRAP_NO_ROUTE : TRAP_NONE;
        drop_rsn = i_cfg.no_route_trap ? DROP_NONE : DROP_NO_ROUTE;
      end
      OUT_NH_TRAP:      trap_rsn = TRAP_ROUTE;
      OUT_NH_DROP:      drop_rsn = DROP_NEXT_HOP;
      OUT_IP_EXC: begin
        trap_rsn = i_cfg.ip_exc_trap ? TRAP_IP_EXCEPTION : TRAP_NONE;
        drop_rsn = i_cfg.ip_exc_trap ? DROP_NONE : DROP_IP_EXCEPTION;
      end
      OUT_TTL: begin
        trap_rsn = i_cfg.ttl_trap ? TRAP_TTL_EXPIRED : TRAP_NONE;
        drop_rsn = i_cfg.ttl_trap ? DROP_NONE : DROP_TTL_EXPIRED;
      end
      OUT_ROUTER_TRAP:  trap_rsn = TRAP_ROUTER_MAC;
      OUT_DISCARD:      drop_rsn = DROP_DISCARD_ENTRY;
      OUT_EM_TRAP:      trap_rsn = TRAP_EM_ENTRY;
      OUT_SAME_PORT:    drop_rsn = DROP_SAME_PORT;
      OUT_GROUP, OUT_FLOOD: begin
        drop_rsn = (i_group.rep_len == '0) ? DROP_EMPTY_GROUP : DROP_NONE;
      end
      default:          ;
    endcase
    is_drop = (drop_rsn != DROP_NONE);
    is_trap = (trap_rsn != TRAP_NONE);
  end

  // Mirror and copy-to-CPU requests of a forwarded frame, by source.
  logic  mir_req;
  logic  copy_req;
  port_t uc_port;  // unicast destination (routed or bridged)

  always_comb begin
    uc_port  = (outcome == OUT_ROUTE) ? i_nhop.egr_port : dst_port;
    mir_req  = i_pkt.mirror;
    copy_req = 1'b0;
    case (outcome)
      OUT_ROUTE: begin
        mir_req  = i_pkt.mirror || i_egr_mirror[uc_port] || i_nhop.mirror;
        copy_req = i_nhop.copy_cpu;
      end
      OUT_UNICAST: begin
        mir_req  = i_pkt.mirror || i_egr_mirror[uc_port] || dst.mirror;
        copy_req = dst.copy_cpu;
      end
      OUT_GROUP: begin
        mir_req  = i_pkt.mirror || dst.mirror;
        copy_req = dst.copy_cpu;
      end
      default: ;
    endcase
  end

  // Fields of the packet record used before this stage (keys, table addresses), and the
  // location fields of the lookups (for learning), are not used by the precedence.
  logic unused_bits;
  assign unused_bits = ^{i_pkt, dst, src, i_cfg.rsvd};

  always_comb begin
    o_desc             = '0;
    // Fields every descriptor carries.
    o_desc.vid         = i_pkt.vid;
    o_desc.tc          = i_pkt.tc;
    o_desc.present     = i_pkt.present;
    o_desc.off         = i_pkt.off;
    o_desc.src_port    = i_pkt.ing_port;
    o_desc.len         = i_pkt.len;
    o_desc.trace       = i_pkt.trace;
    o_desc.trace_id    = i_pkt.trace_id;
    o_desc.ts          = i_pkt.ts;
    o_desc.prio_tag    = i_pkt.has_tag && (i_pkt.tag_vid == '0);
    o_desc.rw.vlan_vid = i_pkt.vid;
    o_desc.rw.vlan_pcp = i_pkt.pri;
    if (is_drop) begin
      o_desc.action      = ACT_DROP;
      o_desc.drop_reason = drop_rsn;
    end else if (is_trap) begin
      o_desc.action      = ACT_FORWARD;
      o_desc.dst_port    = CPU_PORT;
      o_desc.dst_queue   = '0;
      o_desc.rw.trap_hdr = 1'b1;
      o_desc.trap_reason = trap_rsn;
    end else begin
      case (outcome)
        OUT_DIRECTED: begin
          o_desc.action    = ACT_FORWARD;
          o_desc.dst_port  = i_pkt.inj_port;
          o_desc.dst_queue = i_pkt.inj_queue;
          o_desc.tc        = 3'(i_pkt.inj_queue);
          if (i_pkt.inj_port == CPU_PORT) begin
            o_desc.trap_reason = TRAP_INJECT_DIRECTED;
            o_desc.rw.trap_hdr = 1'b1;
          end
        end
        OUT_ROUTE: begin
          o_desc.action      = ACT_FORWARD;
          o_desc.dst_port    = i_nhop.egr_port;
          o_desc.dst_queue   = i_nhop.queue_sel ? i_nhop.egr_queue : i_pkt.dst_q;
          o_desc.rw.routed   = 1'b1;
          o_desc.rw.nhop     = i_pkt.lpm_nhop;
          o_desc.rw.vlan_vid = i_nhop.egr_vid;
          o_desc.rw.vlan_op  = routed_vlan_op(i_pkt.has_tag, i_nhop.egr_untagged);
          o_desc.rw.trap_hdr = (i_nhop.egr_port == CPU_PORT);
        end
        OUT_UNICAST: begin
          o_desc.action      = ACT_FORWARD;
          o_desc.dst_port    = dst_port;
          o_desc.dst_queue   = i_pkt.dst_q;
          o_desc.rw.trap_hdr = (dst_port == CPU_PORT);
          o_desc.rw.vlan_op  = egress_vlan_op(i_pkt.has_tag, i_pkt.tag_vid, dst_untagged);
        end
        default: begin  // OUT_GROUP, OUT_FLOOD with a list that is not empty
          o_desc.action    = ACT_GROUP;
          o_desc.group     = (outcome == OUT_GROUP) ? group_t'(dst.dest.index) : i_pkt.flood_group;
          o_desc.rep_base  = i_group.rep_base;
          o_desc.rep_len   = i_group.rep_len;
          o_desc.excl_src  = i_group.excl_src;
          o_desc.dst_queue = i_pkt.dst_q;
        end
      endcase
      if (outcome != OUT_DIRECTED) begin
        o_desc.mirror = mir_req;
        // A frame already bound for the CPU port gets no copy to it.
        o_desc.copy_cpu = copy_req &&
            !(o_desc.action == ACT_FORWARD && o_desc.dst_port == CPU_PORT);
        if (o_desc.copy_cpu) begin
          o_desc.trap_reason = TRAP_COPY;
        end
      end
    end
    if (o_desc.mirror) begin
      o_desc.mir_port  = i_cfg.mir_port;
      o_desc.mir_queue = i_cfg.mir_queue;
    end
  end

endmodule : ita_rsv_resolve
