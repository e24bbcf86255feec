// ita_rsv_resolve: precedence of drop, trap, mirror and forward for one packet.
//
// Function: combinational. From the packet record of the resolver pipeline and the two
// exact-match results, builds the packet descriptor by the written precedence of the
// specification chapter "Action resolver" (first matching row wins):
//   malformed drop > bad inject header drop > directed inject > unknown VLAN drop >
//   VLAN ingress filter drop > source discard drop > reserved multicast trap >
//   router MAC (routing placeholder drop, or trap when not IP) > discard entry drop >
//   trap entry > same port drop > known unicast forward > multicast group > flood.
// Mirror is set on the last three outcomes when the ingress port mirrors. Trapped frames go
// to the CPU port, queue 0, with the trap header. The replication placeholder drop is not
// here: the resolver applies it as its final stage.
// Latency: none (combinational); the resolver registers the result.
// Handshakes: none.
module ita_rsv_resolve
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_rsv_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  rsv_pkt_t   i_pkt,
    input  em_result_t i_dst,
    input  em_result_t i_src,
    output pkt_desc_t  o_desc
);

  localparam port_t CPU_PORT = port_t'(cpu_port(CFG));

  // Descriptor outcomes, in precedence order (the decision below follows this order).
  typedef enum logic [3:0] {
    OUT_MALFORMED,
    OUT_INJ_BAD,
    OUT_DIRECTED,
    OUT_UNKNOWN_VLAN,
    OUT_FILTER,
    OUT_SRC_DISCARD,
    OUT_RSVD_MC,
    OUT_ROUTING,
    OUT_ROUTER_TRAP,
    OUT_DISCARD,
    OUT_EM_TRAP,
    OUT_SAME_PORT,
    OUT_UNICAST,
    OUT_GROUP,
    OUT_FLOOD
  } outcome_e;

  outcome_e outcome;
  port_t    dst_port;
  logic     dst_untagged;

  assign dst_port = port_t'(i_dst.dest.index);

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
    end else if (i_src.hit && i_src.dest.kind == EMD_DISCARD) begin
      outcome = OUT_SRC_DISCARD;
    end else if (i_pkt.rsvd_mc) begin
      outcome = OUT_RSVD_MC;
    end else if (i_pkt.routed && i_pkt.is_ip) begin
      outcome = OUT_ROUTING;
    end else if (i_pkt.routed) begin
      outcome = OUT_ROUTER_TRAP;
    end else if (i_dst.hit && i_dst.dest.kind == EMD_DISCARD) begin
      outcome = OUT_DISCARD;
    end else if (i_dst.hit && i_dst.dest.kind == EMD_TRAP) begin
      outcome = OUT_EM_TRAP;
    end else if (i_dst.hit && i_dst.dest.kind == EMD_PORT && dst_port == i_pkt.ing_port) begin
      outcome = OUT_SAME_PORT;
    end else if (i_dst.hit && i_dst.dest.kind == EMD_PORT) begin
      outcome = OUT_UNICAST;
    end else if (i_dst.hit) begin
      outcome = OUT_GROUP;
    end else begin
      outcome = OUT_FLOOD;
    end
  end

  // Fields of the packet record used before this stage (keys, table addresses), and the
  // location fields of the lookups (for learning), are not used by the precedence.
  logic unused_bits;
  assign unused_bits  = ^{i_pkt, i_dst, i_src};

  // Egress tagging of a known unicast frame from the VLAN's untagged set.
  assign dst_untagged = i_pkt.untagged[dst_port];

  function automatic vlan_op_e egress_vlan_op(logic has_tag, vid_t tag_vid, logic egress_untagged);
    if (has_tag && egress_untagged) begin
      return VOP_POP;
    end else if (!has_tag && !egress_untagged) begin
      return VOP_PUSH;
    end else if (has_tag && tag_vid == '0) begin
      // Priority-tagged frame to a tagged egress: the tag gets the ingress VID.
      return VOP_REWRITE;
    end
    return VOP_NONE;
  endfunction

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
    o_desc.rw.vlan_vid = i_pkt.vid;
    o_desc.rw.vlan_pcp = i_pkt.pri;
    o_desc.action      = ACT_DROP;
    case (outcome)
      OUT_MALFORMED:    o_desc.drop_reason = DROP_MALFORMED;
      OUT_INJ_BAD:      o_desc.drop_reason = DROP_INJECT_HEADER;
      OUT_UNKNOWN_VLAN: o_desc.drop_reason = DROP_UNKNOWN_VLAN;
      OUT_FILTER:       o_desc.drop_reason = DROP_VLAN_FILTER;
      OUT_SRC_DISCARD:  o_desc.drop_reason = DROP_SRC_DISCARD;
      OUT_ROUTING:      o_desc.drop_reason = DROP_NO_ROUTE;
      OUT_DISCARD:      o_desc.drop_reason = DROP_DISCARD_ENTRY;
      OUT_SAME_PORT:    o_desc.drop_reason = DROP_SAME_PORT;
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
      OUT_RSVD_MC, OUT_ROUTER_TRAP, OUT_EM_TRAP: begin
        o_desc.action = ACT_FORWARD;
        o_desc.dst_port = CPU_PORT;
        o_desc.dst_queue = '0;
        o_desc.rw.trap_hdr = 1'b1;
        o_desc.trap_reason = (outcome == OUT_RSVD_MC) ? TRAP_RESERVED_MC :
                             (outcome == OUT_ROUTER_TRAP) ? TRAP_ROUTER_MAC : TRAP_EM_ENTRY;
      end
      OUT_UNICAST: begin
        o_desc.action      = ACT_FORWARD;
        o_desc.dst_port    = dst_port;
        o_desc.dst_queue   = i_pkt.dst_q;
        o_desc.mirror      = i_pkt.mirror;
        o_desc.rw.trap_hdr = (dst_port == CPU_PORT);
        o_desc.rw.vlan_op  = egress_vlan_op(i_pkt.has_tag, i_pkt.tag_vid, dst_untagged);
      end
      OUT_GROUP: begin
        o_desc.action    = ACT_GROUP;
        o_desc.group     = group_t'(i_dst.dest.index);
        o_desc.dst_queue = i_pkt.dst_q;
        o_desc.mirror    = i_pkt.mirror;
      end
      default: begin  // OUT_FLOOD: unknown unicast, broadcast, unknown multicast
        o_desc.action    = ACT_GROUP;
        o_desc.group     = i_pkt.flood_group;
        o_desc.dst_queue = i_pkt.dst_q;
        o_desc.mirror    = i_pkt.mirror;
      end
    endcase
  end

endmodule : ita_rsv_resolve
