// ita_rsv_pkg: tables, layouts and internal types of the action resolver (RSV).
//
// Table-access layouts are the packed structs below, LSB first in the 128-bit data word;
// bits above a struct read 0 and are ignored on a write. The specification chapter
// "Action resolver" lists every field.
package ita_rsv_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  // Which priority field sets the traffic class.
  typedef enum logic [1:0] {
    TRUST_PORT = 2'd0,  // the port default priority
    TRUST_PCP  = 2'd1,  // the outer tag's PCP (port default priority when untagged)
    TRUST_DSCP = 2'd2   // the IP DSCP (as TRUST_PCP when the frame has no IP header)
    // 2'd3 is reserved and acts as TRUST_PORT
  } trust_e;

  // TBL_RSV_PORT, one entry per port, the CPU port included (index = port id). 20 bits:
  // dflt_vid 11:0, dflt_pri 14:12, trust 16:15, mirror 17, egr_mirror 18, learn_en 19.
  typedef struct packed {
    logic       learn_en;    // source lookups of frames from this port may learn
    logic       egr_mirror;  // mirror unicast frames to this port (egress mirroring)
    logic       mirror;      // mirror every frame forwarded from this port (ingress mirroring)
    trust_e     trust;
    logic [2:0] dflt_pri;    // priority of untagged frames, and of every frame under TRUST_PORT
    vid_t       dflt_vid;    // VLAN of untagged and priority-tagged frames
  } rsv_port_t;

  // TBL_RSV_VLAN, one entry per VID below CFG.VLANS. 31 bits: member 8:0, untagged 17:9,
  // flood_group 27:18, learn_en 28, route_en 29, valid 30. Port bits at or above
  // all_ports(CFG) are written as 0.
  typedef struct packed {
    logic               valid;        // VLAN exists
    logic               route_en;     // frames to the router MAC are routed
    logic               learn_en;     // source hits set the hit bit (learning)
    group_t             flood_group;  // group for unknown unicast, broadcast, multicast
    logic [MAX_PORTS:0] untagged;     // egress ports that send the VLAN untagged
    logic [MAX_PORTS:0] member;       // member ports (ingress filter, bit = port id)
  } rsv_vlan_t;

  // Next-hop action (forwarding half).
  typedef enum logic [1:0] {
    NH_DROP    = 2'd0,  // drop with DROP_NEXT_HOP (the entry as the init sweep leaves it)
    NH_FORWARD = 2'd1,  // route to the next hop's port
    NH_TRAP    = 2'd2   // trap to the CPU port with TRAP_ROUTE
    // 2'd3 is refused by table access
  } nh_action_e;

  // TBL_RSV_NHOP, forwarding half, one entry per next hop. 25 bits: port 3:0, queue 6:4,
  // queue_sel 7, action 9:8, mirror 10, copy_cpu 11, egr_vid 23:12, egr_untagged 24.
  typedef struct packed {
    logic       egr_untagged;  // the routed frame leaves without an outer tag
    vid_t       egr_vid;       // VID of the routed frame's outer tag
    logic       copy_cpu;      // also a copy to the CPU port (TRAP_COPY)
    logic       mirror;        // also a copy to the mirror port
    nh_action_e action;
    logic       queue_sel;     // 1: egr_queue, 0: the frame's traffic-class queue
    queue_t     egr_queue;
    port_t      egr_port;
  } rsv_nhop_t;

  // TBL_RSV_GROUP, one entry per multicast group. 26 bits: rep_base 11:0, rep_len 24:12,
  // excl_src 25.
  typedef struct packed {
    logic           excl_src;  // no copy to the ingress port
    logic [REP_W:0] rep_len;   // replication-list entries, 0 = empty group
    rep_idx_t       rep_base;  // first replication-list entry
  } rsv_group_t;

  // TBL_RSV_CONFIG, one entry (index 0). 11 bits: mir_port 3:0, mir_queue 6:4, no_route_trap 8,
  // ttl_trap 9, ip_exc_trap 10.
  typedef struct packed {
    logic   ip_exc_trap;    // routed IPv4 options or fragment: 1 trap, 0 drop
    logic   ttl_trap;       // routed TTL or hop limit at or below 1: 1 trap, 0 drop
    logic   no_route_trap;  // routed frame without a matching prefix: 1 trap, 0 drop
    logic   rsvd;
    queue_t mir_queue;      // mirror copies: queue
    port_t  mir_port;       // mirror copies: port
  } rsv_config_t;

  // TBL_RSV_PCP_MAP (8 entries, index = PCP) and TBL_RSV_DSCP_MAP (64 entries, index = DSCP):
  // traffic class in bits 2:0.
  typedef logic [2:0] rsv_tc_t;

  localparam int unsigned PCP_ENTRIES = 8;
  localparam int unsigned DSCP_ENTRIES = 64;

  // Reserved multicast destinations 01-80-C2-00-00-00 to -0F (mac_t bits 47:40 are the first
  // byte on the wire).
  localparam logic [43:0] RSVD_MC_PREFIX = 44'h0180_C200_000;

  // What the resolver carries per packet from its input to the decision stage.
  typedef struct packed {
    // from the parse result
    hdr_vec_t           present;
    hdr_offsets_t       off;
    mac_t               mac_da;
    mac_t               mac_sa;
    logic               has_tag;       // outer tag present
    vid_t               tag_vid;
    logic [2:0]         tag_pcp;
    logic               is_ip;         // IPv4 or IPv6 present
    logic               malformed;
    logic               directed;      // directed inject frame
    port_t              inj_port;
    queue_t             inj_queue;
    logic               inj_bad;       // inject port or queue out of range
    port_t              ing_port;      // ingress port (pipeline inject: the port it acts as)
    len_t               len;
    logic               trace;
    trace_id_t          trace_id;
    ts_t                ts;
    logic               rsvd_mc;       // destination is a reserved multicast address
    logic               router_da;     // destination is the router MAC
    logic               l3;            // MPLS label, IPv4 or IPv6 present (routable)
    logic               lpm_lkp;       // a prefix lookup was issued for this packet
    logic               fam_ip;        // the routable header is IPv4 or IPv6 (not MPLS)
    logic               ttl_expired;   // TTL, hop limit or label TTL at or below 1
    logic               ip_exc;        // IPv4 options or an IP fragment
    // from the port table, stage 1
    logic               mirror;
    logic               learn_en;
    vid_t               vid;           // ingress VLAN
    logic [2:0]         pri;           // frame priority (tag PCP or port default)
    logic               vid_oob;       // VID at or above CFG.VLANS
    // from the VLAN table and the maps, stage 2
    logic               unknown_vlan;
    logic               filtered;      // ingress port not a member
    logic               routed;        // router MAC and routing enabled on the VLAN
    group_t             flood_group;
    logic [MAX_PORTS:0] untagged;
    logic [2:0]         tc;
    queue_t             dst_q;         // traffic class clipped to the port's queues
    logic               lkp;           // EM lookups were issued for this packet
    // from the exact-match engine, stage EM_STAGE
    em_result_t         dst;           // destination lookup (a miss without lookups)
    em_result_t         src;           // source lookup
    // from the prefix-match engine, stage LPM_RES_STAGE
    logic               lpm_hit;
    nhop_t              lpm_nhop;
  } rsv_pkt_t;

endpackage : ita_rsv_pkg
