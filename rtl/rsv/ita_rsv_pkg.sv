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

  // TBL_RSV_PORT, one entry per port, the CPU port included (index = port id). 18 bits:
  // dflt_vid 11:0, dflt_pri 14:12, trust 16:15, mirror 17.
  typedef struct packed {
    logic       mirror;    // mirror every frame forwarded from this port (ingress mirroring)
    trust_e     trust;
    logic [2:0] dflt_pri;  // priority of untagged frames, and of every frame under TRUST_PORT
    vid_t       dflt_vid;  // VLAN of untagged and priority-tagged frames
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
    // from the port table, stage 1
    logic               mirror;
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
  } rsv_pkt_t;

endpackage : ita_rsv_pkg
