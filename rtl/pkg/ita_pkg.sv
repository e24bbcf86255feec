// ita_pkg: types and encodings of every interface between the units of Itasca-ESW.
//
// Types are sized by the MAX_* limits of ita_cfg_pkg so that one definition serves every
// configuration; the wide data word of the core bus is not part of these types and is
// carried beside them as logic [CFG.CORE_W-1:0]. The meaning of every field is given in the
// specification, chapter "Interfaces between units"; the comments here are a summary.
package ita_pkg;

  import ita_cfg_pkg::*;

  // -----------------------------------------------------------------------------------------
  // Common scalar types
  // -----------------------------------------------------------------------------------------
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [QID_W-1:0] qid_t;
  typedef logic [CELL_W-1:0] cell_ptr_t;
  typedef logic [PD_W-1:0] pd_ptr_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [VID_W-1:0] vid_t;
  typedef logic [NHOP_W-1:0] nhop_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [REP_W-1:0] rep_idx_t;
  typedef logic [TS_W-1:0] ts_t;
  typedef logic [TRACE_ID_W-1:0] trace_id_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [BYTE_W-1:0] byte_idx_t;
  typedef logic [7:0] hdr_off_t;  // byte offset of a header within the 256-byte parse window
  typedef logic [47:0] mac_t;

  // MAC stream beat (AXI4-Stream of a MAC port, of the CPU inject and of the trap port): data
  // bits and byte keep bits.
  localparam int unsigned MAC_DATA_W = 64;
  localparam int unsigned MAC_KEEP_W = MAC_DATA_W / 8;

  // -----------------------------------------------------------------------------------------
  // Drop reasons: every discarded frame carries exactly one, and is counted once
  // -----------------------------------------------------------------------------------------
  typedef enum logic [5:0] {
    DROP_NONE           = 6'd0,
    DROP_ING_OVERFLOW   = 6'd1,   // ingress packet FIFO full in the middle of a frame
    DROP_RUNT           = 6'd2,   // frame shorter than 60 bytes
    DROP_OVERSIZE       = 6'd3,   // frame longer than the port maximum, truncated
    DROP_MAC_ERROR      = 6'd4,   // tuser error on the last ingress beat
    DROP_RX_DISABLED    = 6'd5,   // receive disabled on the port
    DROP_MALFORMED      = 6'd6,   // parser malformed mark
    DROP_UNKNOWN_VLAN   = 6'd7,   // VLAN not in the VLAN table or not valid
    DROP_VLAN_FILTER    = 6'd8,   // ingress port not a member of the VLAN
    DROP_SAME_PORT      = 6'd9,   // destination equals the ingress port
    DROP_DISCARD_ENTRY  = 6'd10,  // MAC entry with the discard action
    DROP_NO_ROUTE       = 6'd11,  // routed frame without a matching prefix
    DROP_TTL_EXPIRED    = 6'd12,  // TTL or hop limit expired and not trapped
    DROP_ADMISSION      = 6'd13,  // dynamic threshold of the destination queue
    DROP_BUF_EXHAUSTED  = 6'd14,  // no free cell in the middle of a frame
    DROP_NO_DESCRIPTOR  = 6'd15,  // no free packet descriptor
    DROP_EMPTY_GROUP    = 6'd16,  // flood or multicast group without members
    DROP_NEXT_HOP       = 6'd17,  // route or next hop with the drop action
    DROP_IP_EXCEPTION   = 6'd18,  // routed frame with IPv4 options or a fragment, set to drop
    DROP_TX_DISABLED    = 6'd19,  // transmit disabled on the egress port
    DROP_INJECT_HEADER  = 6'd20,  // invalid CPU inject header
    DROP_SRC_DISCARD    = 6'd21,  // source MAC entry with the discard action
    // Aborted on the egress stream (counted at the transmit side, never as transmitted)
    DROP_TX_ABORT_RESET = 6'd22,  // frame cut or flushed by a reset of its port clock
    DROP_TX_ABORT_BAD   = 6'd23   // frame known bad, sent with the abort (tuser)
  } drop_reason_e;
  localparam int unsigned NUM_DROP_REASONS = 32;  // counter slots reserved for drop reasons

  // -----------------------------------------------------------------------------------------
  // Trap and copy reasons: the frame (or a copy of it) goes to the CPU port
  // -----------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TRAP_NONE            = 4'd0,
    TRAP_RESERVED_MC     = 4'd1,  // destination 01-80-C2-00-00-00 to -0F
    TRAP_EM_ENTRY        = 4'd2,  // MAC entry with the trap action
    TRAP_TTL_EXPIRED     = 4'd3,  // routed frame with TTL or hop limit at or below 1
    TRAP_ROUTE           = 4'd4,  // route with the trap action
    TRAP_ROUTER_MAC      = 4'd5,  // frame to the router MAC that cannot be routed in hardware
    TRAP_COPY            = 4'd6,  // copy-to-CPU of a forwarded frame
    TRAP_INJECT_DIRECTED = 4'd7,  // directed inject frame sent to the CPU port itself
    TRAP_NO_ROUTE        = 4'd8,  // routed frame without a matching prefix, set to trap
    TRAP_IP_EXCEPTION    = 4'd9   // routed frame with IPv4 options or a fragment, set to trap
  } trap_reason_e;

  // -----------------------------------------------------------------------------------------
  // CPU inject header (16 bytes in front of an injected frame, byte 0 first on the wire)
  //   byte 0      : mode (inject_mode_e)
  //   byte 1      : flags, bit 0 = trace
  //   byte 2      : port (pipeline mode: ingress port; directed mode: egress port)
  //   byte 3      : queue (directed mode)
  //   bytes 4-5   : trace id, most significant byte first
  //   bytes 6-15  : reserved, zero
  // -----------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    INJ_NONE     = 2'd0,  // frame from a MAC port
    INJ_PIPELINE = 2'd1,  // through the pipeline as if received on the given port
    INJ_DIRECTED = 2'd2,  // straight to the given egress port and queue, no lookups
    INJ_RESERVED = 2'd3   // not a mode: an inject header carrying it is invalid
  } inject_mode_e;
  localparam int unsigned INJECT_HDR_B = 16;

  // CPU trap header (16 bytes in front of a trapped frame, byte 0 first on the wire)
  //   byte 0      : trap reason (trap_reason_e), or 0 for a frame of a directed queue
  //   byte 1      : ingress port
  //   bytes 2-3   : original length, most significant byte first
  //   bytes 4-5   : trace id
  //   bytes 6-7   : drop reason of the frame, where a drop was overridden by a trap
  //   bytes 8-11  : ingress timestamp (core cycles)
  //   bytes 12-15 : reserved, zero
  localparam int unsigned TRAP_HDR_B = 16;

  // -----------------------------------------------------------------------------------------
  // Core bus (ING -> PRS -> BM): the word is carried beside this control record
  // -----------------------------------------------------------------------------------------
  // Metadata of a frame, valid with its start mark.
  typedef struct packed {
    port_t        src_port;   // ingress port; the CPU port for an injected frame
    len_t         len;        // frame length in bytes (after inject header removal)
    inject_mode_e inj_mode;   // how an injected frame is handled
    port_t        inj_port;   // pipeline: ingress port it acts as; directed: egress port
    queue_t       inj_queue;  // directed: egress queue
    logic         trace;      // frame is traced (inject flag)
    trace_id_t    trace_id;
    ts_t          ts;         // ingress timestamp (core cycles, at the packer)
  } sop_meta_t;

  // Control of one core word. At most one start and one end per word: a frame is at least
  // 60 bytes, so a start and an end in one word belong either to the same frame (end at or
  // after the start) or to two frames (end before the start: a shared word).
  typedef struct packed {
    logic      sop;        // a frame starts in this word
    lane_t     sop_lane;   // ... at this 8-byte lane
    logic      eop;        // a frame ends in this word
    byte_idx_t eop_byte;   // ... with this byte as its last
    logic      err;        // the frame that ends here is in error (MAC error or truncated)
    logic      err_trunc;  // ... and the error is truncation (oversize), else MAC error
    sop_meta_t meta;       // metadata of the frame that starts here
  } core_ctl_t;

  // -----------------------------------------------------------------------------------------
  // Parse result (PRS -> EM, LPM, RSV; parts carried into the descriptor)
  // -----------------------------------------------------------------------------------------
  // Presence vector bit positions.
  typedef enum int unsigned {
    HDR_ETH = 0,
    HDR_VLAN0 = 1,  // outer tag (TPID 0x8100 or 0x88A8)
    HDR_VLAN1 = 2,  // inner tag (TPID 0x8100)
    HDR_MPLS0 = 3,
    HDR_MPLS1 = 4,
    HDR_IPV4 = 5,
    HDR_IPV6 = 6,
    HDR_EXT0 = 7,  // first IPv6 extension header
    HDR_EXT1 = 8,  // second IPv6 extension header
    HDR_TCP = 9,
    HDR_UDP = 10,
    HDR_PAYLOAD = 11  // payload offset valid
  } hdr_bit_e;
  localparam int unsigned NUM_HDR = 12;
  typedef logic [NUM_HDR-1:0] hdr_vec_t;

  // Malformed causes (first cause found, in header order).
  typedef enum logic [2:0] {
    MAL_NONE      = 3'd0,
    MAL_VERSION   = 3'd1,  // IP version field does not match the EtherType
    MAL_IHL       = 3'd2,  // IPv4 IHL below 5
    MAL_LENGTH    = 3'd3,  // IP total or payload length inconsistent with the frame
    MAL_TRUNCATED = 3'd4,  // frame ends inside a header
    MAL_CHECKSUM  = 3'd5   // IPv4 header checksum wrong
  } malformed_e;

  // Header offsets from frame byte 0; valid where the presence bit is set.
  typedef struct packed {
    hdr_off_t vlan0;
    hdr_off_t vlan1;
    hdr_off_t mpls0;
    hdr_off_t mpls1;
    hdr_off_t l3;       // IPv4 or IPv6
    hdr_off_t ext0;
    hdr_off_t ext1;
    hdr_off_t l4;       // TCP or UDP
    hdr_off_t payload;
  } hdr_offsets_t;

  // VLAN tag control information (parse_result_t.vlan0_tci, vlan1_tci).
  typedef struct packed {
    logic [2:0] pcp;  // priority code point
    logic       dei;  // drop eligible indicator
    vid_t       vid;
  } vlan_tci_t;

  typedef struct packed {
    sop_meta_t    meta;        // the frame's metadata, passed through
    hdr_vec_t     present;
    hdr_offsets_t off;
    logic         parse_stop;  // parse stopped: third extension header or past the window
    mac_t         mac_da;
    mac_t         mac_sa;
    logic [15:0]  ethertype;   // EtherType after the tags (and of the MPLS-free stack)
    logic [15:0]  vlan0_tci;
    logic [15:0]  vlan1_tci;
    logic [31:0]  mpls0;       // label stack entry: label, TC, S, TTL
    logic [31:0]  mpls1;
    logic [127:0] ip_src;      // IPv4 address in bits 31:0, upper bits zero
    logic [127:0] ip_dst;
    logic [7:0]   ip_proto;    // IPv4 protocol, or IPv6 next header after the extensions
    logic [7:0]   ttl;         // TTL or hop limit
    logic [5:0]   dscp;
    logic [1:0]   ecn;
    logic [15:0]  l4_sport;
    logic [15:0]  l4_dport;
    logic [7:0]   tcp_flags;   // CWR ECE URG ACK PSH RST SYN FIN
    logic         malformed;
    malformed_e   mal_cause;
    logic         fragmented;  // IPv4 MF or offset, or an IPv6 fragment header
  } parse_result_t;

  // -----------------------------------------------------------------------------------------
  // Exact-match lookup (EM)
  // -----------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    EMD_PORT    = 2'd0,  // unicast to a port
    EMD_GROUP   = 2'd1,  // multicast group
    EMD_DISCARD = 2'd2,  // drop the frame
    EMD_TRAP    = 2'd3   // send the frame to the CPU port
  } em_dest_kind_e;

  typedef struct packed {
    em_dest_kind_e kind;
    logic [GROUP_W-1:0] index;  // port id (low bits) or group index
  } em_dest_t;

  typedef struct packed {
    vid_t vid;
    mac_t mac;
  } em_key_t;

  // Table entry, as stored in a bucket way or a CAM slot and as read by table access.
  typedef struct packed {
    logic     valid;
    logic     is_static;  // never aged, never moved by learning
    logic     mirror;     // destination lookup hit: also a copy to the mirror port
    logic     copy_cpu;   // destination lookup hit: also a copy to the CPU port (TRAP_COPY)
    em_key_t  key;
    em_dest_t dest;
  } em_entry_t;

  typedef struct packed {
    logic        hit;
    em_dest_t    dest;
    logic        is_static;
    logic        mirror;     // the entry's mirror flag
    logic        copy_cpu;   // the entry's copy-to-CPU flag
    logic [1:0]  where;      // 0: hash 0 bucket, 1: hash 1 bucket, 2: CAM
    logic [15:0] loc;        // way and bucket, or CAM slot, of the hit
  } em_result_t;

  // Cycles from a lookup presented to the exact-match engine to its results (both lookups of
  // a packet together); the resolver aligns its pipeline to it.
  localparam int unsigned EM_LATENCY = 4;

  // -----------------------------------------------------------------------------------------
  // Prefix lookup (LPM)
  // -----------------------------------------------------------------------------------------
  // Key family: each has its own root in the trie.
  typedef enum logic [1:0] {
    LPM_IPV4 = 2'd0,  // IPv4 destination address
    LPM_IPV6 = 2'd1,  // upper 64 bits of the IPv6 destination address
    LPM_MPLS = 2'd2   // outer MPLS label, a full-length (/20) prefix
    // 2'd3 is reserved: the lookup returns a miss
  } lpm_family_e;

  typedef struct packed {
    logic        vld;
    lpm_family_e family;
    logic [63:0] addr;    // key left-aligned: IPv4 in 63:32, IPv6 upper 64 bits, label 63:44
  } lpm_key_t;

  typedef struct packed {
    logic  vld;
    logic  hit;   // a prefix (or the family's default route) matched
    nhop_t nhop;  // next hop of the longest match, 0 on a miss
  } lpm_result_t;

  // Cycles from a key presented to the prefix-match engine to its result; the resolver aligns
  // its pipeline to it.
  localparam int unsigned LPM_LATENCY = 9;

  // -----------------------------------------------------------------------------------------
  // Packet descriptor (RSV -> BM -> QM or MCR)
  // -----------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ACT_FORWARD = 2'd0,  // unicast to dst_port / dst_queue
    ACT_GROUP   = 2'd1,  // replicate to group (flood, multicast)
    ACT_DROP    = 2'd2   // discard, drop_reason says why
  } action_e;

  // Rewrite instruction for the editor. The resolver sets it for a unicast frame; the
  // replicator sets the VLAN fields of each copy from its replication-list entry; the
  // editor adds the next hop's rewrite half (TBL_PED_NHOP: MAC addresses, MPLS operation)
  // for a routed frame.
  typedef enum logic [1:0] {
    VOP_NONE    = 2'd0,
    VOP_PUSH    = 2'd1,
    VOP_POP     = 2'd2,
    VOP_REWRITE = 2'd3
  } vlan_op_e;

  typedef enum logic [1:0] {
    MOP_NONE = 2'd0,
    MOP_PUSH = 2'd1,
    MOP_POP  = 2'd2,
    MOP_SWAP = 2'd3
  } mpls_op_e;

  typedef struct packed {
    logic       routed;     // L3 rewrite from the next hop, TTL or hop-limit decrement,
                            // incremental IPv4 header checksum update
    nhop_t      nhop;       // next hop (rewrite half read by the editor)
    vlan_op_e   vlan_op;    // outer tag
    vid_t       vlan_vid;   // VID for push or rewrite of the outer tag
    logic [2:0] vlan_pcp;
    vlan_op_e   vlan1_op;   // inner tag (a second tag pushed, popped or rewritten)
    vid_t       vlan1_vid;
    logic       trap_hdr;   // insert the trap header (frame to the CPU port)
  } rewrite_t;

  // Outer-tag operation of a bridged frame from its ingress tag and the egress port's
  // tagging of the VLAN (the VLAN table's untagged set, or a replication-list entry).
  function automatic vlan_op_e egress_vlan_op(logic has_tag, logic [VID_W-1:0] tag_vid,
                                              logic egress_untagged);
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

  typedef struct packed {
    action_e        action;
    port_t          dst_port;
    queue_t         dst_queue;
    group_t         group;
    rep_idx_t       rep_base;     // ACT_GROUP: first replication-list entry of the group
    logic [REP_W:0] rep_len;      // ACT_GROUP: entries in the group's list (not zero)
    logic           excl_src;     // ACT_GROUP: no copy to the ingress port
    logic           copy_cpu;     // also a copy to the CPU port (trap_reason says why)
    logic           mirror;       // also a copy to the mirror port
    port_t          mir_port;     // mirror copy: port and queue (resolver configuration)
    queue_t         mir_queue;
    drop_reason_e   drop_reason;
    trap_reason_e   trap_reason;
    rewrite_t       rw;
    vid_t           vid;          // ingress VLAN
    logic [2:0]     tc;           // traffic class
    hdr_vec_t       present;      // for the editor
    hdr_offsets_t   off;          // for the editor
    port_t          src_port;
    len_t           len;
    logic           trace;
    trace_id_t      trace_id;
    ts_t            ts;           // ingress timestamp
    logic           prio_tag;     // the outer ingress tag has VID 0 (a priority tag)
  } pkt_desc_t;

  // Descriptor slots at the buffer manager: the parser holds this many credits and issues a
  // parse result only with one, so the fixed-latency lookup path never overflows BM.
  localparam int unsigned DESC_CREDITS = 32;

  // -----------------------------------------------------------------------------------------
  // Enqueue, queue status, dequeue (BM/MCR -> QM -> SCH -> QM -> PED)
  // -----------------------------------------------------------------------------------------
  // What the queue manager stores per packet and hands to the dispatcher at dequeue.
  typedef struct packed {
    cell_ptr_t         head;         // first cell
    logic [CELL_W-1:0] ncells;       // cells in the frame
    len_t              len;
    logic              mcast;        // cells shared by reference (not freed on read)
    rewrite_t          rw;
    hdr_vec_t          present;
    hdr_offsets_t      off;
    port_t             src_port;
    trap_reason_e      trap_reason;
    drop_reason_e      drop_reason;
    logic              trace;
    trace_id_t         trace_id;
    ts_t               ts_in;        // ingress timestamp
    ts_t               ts_enq;       // enqueue timestamp (written by QM)
  } qm_pkt_t;

  typedef struct packed {
    logic    vld;
    port_t   port;
    queue_t  queue;
    qm_pkt_t pkt;
  } enq_req_t;

  // A count of packet descriptors, 0..MAX_PDS: packets in one queue (QM to SCH), free
  // descriptors (QM to BM).
  typedef logic [PD_W:0] pd_cnt_t;

  // A count of buffer cells, 0..MAX_CELLS: cells held by one queue or one port (QM to BM and
  // OBS), used cells of the buffer (BM to OBS).
  typedef logic [CELL_W:0] cell_cnt_t;

  // A count of buffer cells held by one queue or one port as the buffer manager's admission
  // compares it (QM to BM): up to 16 x MAX_CELLS - 1, above the largest dynamic threshold
  // (8 x the buffer's cells), saturated at the queue manager's qm_adm_sat of the configuration.
  typedef logic [CELL_W+3:0] adm_cells_t;

  typedef struct packed {
    logic   vld;
    port_t  port;
    queue_t queue;
  } deq_req_t;

  typedef struct packed {
    logic    vld;
    port_t   port;
    queue_t  queue;
    qm_pkt_t pkt;
  } deq_rsp_t;

  // -----------------------------------------------------------------------------------------
  // Multicast (BM -> MCR -> BM): frames that need copies, copy requests and their results
  // (specification, chapters "Multicast replicator" and "Buffer manager")
  // -----------------------------------------------------------------------------------------
  // A frame handed by the buffer manager's join to the replicator.
  typedef struct packed {
    logic              vld;
    cell_ptr_t         head;    // first cell
    logic [CELL_W-1:0] ncells;  // cells of the frame
    len_t              len;     // length counted from the words
    pkt_desc_t         desc;    // the frame's descriptor, as joined
  } mc_frame_t;

  // One copy request of the replicator to the buffer manager's enqueue stage.
  typedef struct packed {
    logic    vld;
    logic    last;   // the frame's last request: the stage posts the frame's final
    logic    none;   // no copy: only the end of the frame (pkt.head, ncells, len valid)
    logic    empty;  // with none: no candidate of the frame was a copy request
    port_t   port;
    queue_t  queue;
    qm_pkt_t pkt;    // the copy (mcast = 1)
  } mc_copy_req_t;

  // The result of each copy request, a fixed latency after it was taken.
  typedef struct packed {
    logic         vld;
    logic         enq;     // copy enqueued
    logic         drop;    // copy dropped, or a frame without a copy request (empty)
    drop_reason_e reason;  // DROP_ADMISSION, DROP_NO_DESCRIPTOR or DROP_EMPTY_GROUP
    qid_t         qid;     // global queue id of the copy
    len_t         bytes;   // frame length
  } mc_copy_res_t;

  // Frame slots per port in the dispatcher's descriptor FIFO: the scheduler starts with this
  // many dequeue credits per port and gets one back each time the dispatcher frees a slot.
  localparam int unsigned PED_DESC_SLOTS = 2;

  // -----------------------------------------------------------------------------------------
  // Cell read (PED -> BM -> PED)
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic       vld;
    port_t      port;      // requesting egress context, returned with the data
    cell_ptr_t  cell_ptr;
    logic [1:0] word;      // word within the cell (0 where one word is one cell)
    logic       free;      // release the cell after this read (last word of a unicast cell)
    logic       last;      // final read of the frame; BM only returns it with the data
    logic       deref;     // final read of a copy of a multicast frame: decrement its
                           // reference count (held with the frame's head cell)
    cell_ptr_t  head;      // deref: the frame's head cell
  } cell_rd_req_t;

  typedef struct packed {
    logic      vld;
    port_t     port;
    cell_ptr_t next;  // next cell of the frame (link entry of the cell read)
    logic      last;  // the request's last flag
  } cell_rd_rsp_t;  // data word beside it: logic [CFG.CORE_W-1:0]

  // -----------------------------------------------------------------------------------------
  // Table-access bus (CTL -> every unit -> CTL)
  // One access is outstanding at a time. The request is a one-cycle pulse; the unit that owns
  // the table id captures it, serves it in an idle slot (or claims one after a bounded wait)
  // and answers with a one-cycle response carrying the request's tag. CTL ignores a response
  // whose tag is not the one it waits for (an access that timed out).
  // -----------------------------------------------------------------------------------------
  localparam int unsigned TA_DATA_W = 128;
  localparam int unsigned TA_INDEX_W = 20;
  // Tag of a table access: a late answer would alias a later access only 2^TA_TAG_W accesses
  // later, far beyond every unit's answer bound (chapter "Registers", table-access window).
  localparam int unsigned TA_TAG_W = 16;
  // Cycles a table access waits for an idle slot of a RAM port shared with the traffic before
  // its unit claims one (the unit's o_ta_stall, or a deferred event in the counter banks).
  localparam int unsigned TA_CLAIM_WAIT = 16;

  typedef enum logic [7:0] {
    TBL_NONE          = 8'h00,
    TBL_ING_PORT      = 8'h01,  // ingress port status and FIFO levels
    TBL_EM_BUCKET0    = 8'h10,  // hash 0 buckets: index = {bucket, way}
    TBL_EM_BUCKET1    = 8'h11,  // hash 1 buckets: index = {bucket, way}
    TBL_EM_CAM        = 8'h12,  // overflow CAM slots
    TBL_EM_LEARNQ     = 8'h13,  // learn queue: a read pops the head entry
    TBL_EM_CFG        = 8'h14,  // learning and aging configuration, index 0
    TBL_LPM_NODE      = 8'h20,  // trie nodes: index = {level, node}
    TBL_LPM_ROOT      = 8'h21,  // per-family roots: index = family
    TBL_LPM_STATUS    = 8'h22,  // drain status and pool sizes (read only)
    TBL_RSV_VLAN      = 8'h30,  // VLAN table
    TBL_RSV_PORT      = 8'h31,  // port configuration
    TBL_RSV_PCP_MAP   = 8'h32,  // PCP to traffic class
    TBL_RSV_DSCP_MAP  = 8'h33,  // DSCP to traffic class
    TBL_RSV_NHOP      = 8'h34,  // next hop, forwarding half
    TBL_RSV_GROUP     = 8'h35,  // multicast groups
    TBL_RSV_CONFIG    = 8'h36,  // resolver configuration: mirror destination, route exceptions
    TBL_MCR_LIST      = 8'h40,  // replication lists
    TBL_MCR_STATUS    = 8'h41,  // replicator status and counts (read only)
    TBL_BM_CELL       = 8'h50,  // buffer cells: index = {cell, 128-bit quarter}
    TBL_BM_LINK       = 8'h51,  // cell link entries
    TBL_BM_STATUS     = 8'h52,  // free counts per bank
    TBL_BM_QADM       = 8'h53,  // admission per queue (alpha, reserve): index = global queue id
    TBL_BM_PADM       = 8'h54,  // admission per port (cell limit): index = port
    TBL_BM_ADM        = 8'h55,  // admission and reference state (read only)
    TBL_QM_QUEUE      = 8'h60,  // queue pointers and depths: index = global queue id
    TBL_QM_PD         = 8'h61,  // packet descriptors
    TBL_SCH_QUEUE     = 8'h70,  // queue scheduling configuration: index = global queue id
    TBL_SCH_PORT      = 8'h71,  // port scheduling configuration: index = port
    TBL_SCH_STATE     = 8'h72,  // scheduler state (read only): index = queue id, 0x80 + port
    TBL_PED_NHOP      = 8'h80,  // next hop, rewrite half
    TBL_OBS_PORT_CNT  = 8'h90,  // port counters: index = {direction, port}
    TBL_OBS_Q_CNT     = 8'h91,  // queue counters: index = {kind, global queue id}
    TBL_OBS_DROP_CNT  = 8'h92,  // drop-reason counters: index = reason
    TBL_OBS_MC_CNT    = 8'h93,  // replicator copy counters: index = {kind, global queue id}
    TBL_OBS_MC_DROP   = 8'h94,  // replicator copy drop counters: index = reason
    TBL_OBS_EM_CNT    = 8'h95,  // exact-match maintenance counters: index = em_evt_e
    TBL_OBS_HIST      = 8'h96,  // latency histogram bins: index = {global queue id, bin}
    TBL_OBS_WM        = 8'h97,  // occupancy watermarks: index = {buffer, global queue id}
    TBL_OBS_CTRL      = 8'h98,  // snapshot request and status, histogram bin edges
    TBL_OBS_CAP_CFG   = 8'h99,  // capture control, status and trigger words: index = entry
    TBL_OBS_CAP_META  = 8'h9A,  // capture record metadata: index = entry
    TBL_OBS_CAP_BYTES = 8'h9B,  // capture record bytes: index = {entry, 16-byte chunk}
    TBL_OBS_TRC_CTRL  = 8'h9C,  // packet tracer control, status and counts: index = entry
    TBL_OBS_TRC_REC   = 8'h9D   // packet tracer records: index = record slot
  } table_id_e;

  typedef struct packed {
    logic                  vld;       // one-cycle pulse
    logic [TA_TAG_W-1:0]   tag;
    logic                  wr;        // 1 = write, 0 = read
    logic                  clr;       // read and clear (counters)
    table_id_e             table_id;
    logic [TA_INDEX_W-1:0] index;
    logic [TA_DATA_W-1:0]  wdata;
  } ta_req_t;

  typedef struct packed {
    logic                 vld;    // one-cycle pulse
    logic [TA_TAG_W-1:0]  tag;
    logic                 err;    // index out of range or table not writable
    logic [TA_DATA_W-1:0] rdata;
  } ta_rsp_t;

  // -----------------------------------------------------------------------------------------
  // Event bus (every unit -> OBS): one event per cycle per counter class
  // -----------------------------------------------------------------------------------------
  // Width of a counter index within a counter class (port, global queue id, reason).
  localparam int unsigned CNT_IDX_W = 8;

  typedef struct packed {
    logic                 vld;
    logic [CNT_IDX_W-1:0] idx;    // counter index within the class
    len_t                 bytes;
  } cnt_evt_t;

  // Bulk counter event: several events of one counter entry at once (the ingress drops,
  // gathered per source and reason so that any drop rate is counted; chapter "Observability
  // unit", event path). pkts is at least 1 when vld.
  localparam int unsigned BULK_PKT_W = 7;
  localparam int unsigned BULK_BYTE_W = LEN_W + BULK_PKT_W;

  typedef struct packed {
    logic                   vld;
    logic [CNT_IDX_W-1:0]   idx;    // counter index within the class
    logic [BULK_PKT_W-1:0]  pkts;   // events (packets) in this bulk event
    logic [BULK_BYTE_W-1:0] bytes;  // their bytes
  } cnt_bulk_evt_t;

  typedef struct packed {
    cnt_evt_t      rx;         // frame accepted from a MAC or the inject port (ING)
    cnt_evt_t      tx;         // frame sent to a MAC or the trap port (PED)
    cnt_evt_t      enq;        // frame enqueued (QM), idx = global queue id
    cnt_evt_t      deq;        // frame dequeued (QM), idx = global queue id
    cnt_evt_t      qdrop;      // frame dropped for a queue (BM admission), idx = global queue id
    cnt_bulk_evt_t drop_ing;   // ingress drops (ING), idx = drop reason, pkts of them
    cnt_evt_t      drop_core;  // pipeline drop (BM and PED), idx = drop reason
    cnt_evt_t      mc_copy;    // copy enqueued by the replicator (MCR), idx = global queue id
    cnt_evt_t      mc_qdrop;   // copy dropped by the replicator (MCR), idx = global queue id
    cnt_evt_t      mc_drop;    // copy dropped by the replicator (MCR), idx = drop reason
    cnt_evt_t      em;         // exact-match maintenance event (EM), idx = em_evt_e
  } evt_bus_t;

  // Exact-match maintenance events (evt_bus_t.em idx).
  typedef enum logic [2:0] {
    EMEV_LEARN_INSERT = 3'd0,  // new dynamic entry inserted by the learn engine
    EMEV_LEARN_MOVE   = 3'd1,  // station move: a dynamic entry's port rewritten
    EMEV_LEARN_FAIL   = 3'd2,  // no free way in either bucket nor in the CAM
    EMEV_LEARN_QFULL  = 3'd3,  // learn event dropped: learn queue full or rate limit
    EMEV_LEARN_DUP    = 3'd4,  // learn event found its key already present (no new entry)
    EMEV_AGE_OUT      = 3'd5   // dynamic entry removed by the aging sweeper
  } em_evt_e;

  // Counter classes, as they index the counter tables.
  typedef enum logic [1:0] {
    PCNT_RX = 2'd0,
    PCNT_TX = 2'd1
  } port_cnt_dir_e;

  typedef enum logic [1:0] {
    QCNT_ENQ  = 2'd0,
    QCNT_DEQ  = 2'd1,
    QCNT_DROP = 2'd2
  } queue_cnt_kind_e;

  // -----------------------------------------------------------------------------------------
  // Capture tap (BM -> OBS capture buffer): the realigned cell words that the buffer
  // manager's aligner hands its writer (the word beside it, logic [CFG.CORE_W-1:0]) and each
  // join of a frame record with its descriptor (specification, chapter "Observability unit",
  // capture buffer).
  // -----------------------------------------------------------------------------------------
  typedef struct packed {
    logic      wvld;       // a cell word is taken by the writer this cycle
    logic      wfirst;     // ... and it is its frame's first cell word
    logic      joined;     // a frame record and its descriptor are joined this cycle
    pkt_desc_t desc;       // joined: the descriptor
    len_t      len;        // join: the frame length counted from the words
    logic      err;        // join: error mark on the frame's last word
    logic      err_trunc;  // join: ... and the error is truncation
    logic      exhausted;  // join: a cell could not be allocated
  } cap_tap_t;

  // -----------------------------------------------------------------------------------------
  // Packet trace (stages -> OBS tracer). A frame injected with the trace flag leaves one
  // record per stage it passes, each with that stage's decision (specification, chapter
  // "Observability unit", packet tracer). Every stage has its own tap; a tap carries at most
  // one record per cycle. A copy of a multicast frame leaves its own replicator, enqueue,
  // dequeue, editor and transmit records.
  // -----------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TRC_ING  = 4'd0,  // aggregator: frame taken from its source onto the core bus
    TRC_PRS  = 4'd1,  // parser: the parse result
    TRC_EM   = 4'd2,  // exact match: destination and source lookups
    TRC_LPM  = 4'd3,  // prefix match: the route lookup (where one was made)
    TRC_RSV  = 4'd4,  // resolver: the packet descriptor
    TRC_BM   = 4'd5,  // buffer manager: admission or abort at the frame's end
    TRC_MCR  = 4'd6,  // replicator: one record per copy made or dropped
    TRC_ENQ  = 4'd7,  // queue manager: enqueue of the frame or of one copy
    TRC_DEQ  = 4'd8,  // queue manager: dequeue
    TRC_EDIT = 4'd9,  // editor: the edits applied
    TRC_TX   = 4'd10  // dispatcher: frame handed to the MAC or the trap port, or aborted
  } trc_stage_e;
  localparam int unsigned NUM_TRC_STAGES = 11;
  localparam int unsigned TRC_DATA_W = 64;

  // One trace record of one stage: data is the stage's record type below, zero-extended.
  typedef struct packed {
    logic                  vld;
    trace_id_t             id;    // the frame's trace id (inject header)
    logic                  last;  // the trace of the frame (or copy) ends here: drop or transmit
    logic [TRC_DATA_W-1:0] data;
  } trc_tap_t;

  typedef trc_tap_t [NUM_TRC_STAGES-1:0] trc_bus_t;  // indexed by trc_stage_e

  // Stage records. Each is at most TRC_DATA_W bits.
  typedef struct packed {  // TRC_ING
    port_t        src_port;
    inject_mode_e inj_mode;
    port_t        inj_port;
    queue_t       inj_queue;
    len_t         len;          // dropped: the bytes received (inject header excluded)
    drop_reason_e drop_reason;  // DROP_NONE, or why the aggregator dropped the frame
    logic [23:0]  ts;           // ingress timestamp, low bits (0 for a dropped frame)
  } trc_ing_t;

  typedef struct packed {  // TRC_PRS
    hdr_vec_t    present;
    malformed_e  mal_cause;   // MAL_NONE: not malformed
    logic        fragmented;
    logic        parse_stop;
    logic [15:0] ethertype;
    logic [7:0]  ip_proto;
    logic [7:0]  ttl;
    vid_t        outer_vid;   // VID of the outer tag, 0 without one
  } trc_prs_t;

  typedef struct packed {  // TRC_EM
    logic        dst_hit;
    em_dest_t    dst_dest;
    logic [1:0]  dst_where;
    logic [13:0] dst_loc;
    logic        src_hit;
    em_dest_t    src_dest;
    logic [1:0]  src_where;
    logic [13:0] src_loc;
  } trc_em_t;

  // The key is not in the record: the resolver would need a delay line to hold it until the
  // result; it is the parse result's destination address or label.
  typedef struct packed {  // TRC_LPM
    lpm_family_e family;
    logic        hit;
    nhop_t       nhop;
  } trc_lpm_t;

  typedef struct packed {  // TRC_RSV
    action_e      action;
    port_t        dst_port;
    queue_t       dst_queue;
    group_t       group;
    drop_reason_e drop_reason;
    trap_reason_e trap_reason;
    logic         copy_cpu;
    logic         mirror;
    logic         routed;
    nhop_t        nhop;
    vid_t         vid;
    logic [2:0]   tc;
  } trc_rsv_t;

  typedef struct packed {  // TRC_BM
    logic              admitted;     // handed to QM (unicast) or to MCR (copies)
    logic              mcast;        // handed to the replicator
    drop_reason_e      drop_reason;  // not admitted: why
    qid_t              qid;          // unicast: the destination queue
    cell_ptr_t         head;
    logic [CELL_W-1:0] ncells;
  } trc_bm_t;

  typedef struct packed {  // TRC_MCR
    logic         enq;          // copy enqueued
    drop_reason_e drop_reason;  // copy dropped: why (DROP_NONE when enqueued)
    port_t        port;
    queue_t       queue;
    vlan_op_e     vlan_op;
    vid_t         vlan_vid;
    trap_reason_e trap_reason;
  } trc_mcr_t;

  typedef struct packed {  // TRC_ENQ
    port_t             port;
    queue_t            queue;
    logic              mcast;
    cell_ptr_t         head;
    logic [CELL_W-1:0] ncells;
    logic [23:0]       ts_enq;  // enqueue timestamp, low bits
  } trc_enq_t;

  typedef struct packed {  // TRC_DEQ
    port_t       port;
    queue_t      queue;
    cell_ptr_t   head;
    len_t        len;
    logic [23:0] sojourn;  // dequeue time minus enqueue timestamp (cycles, saturated)
  } trc_deq_t;

  typedef struct packed {  // TRC_EDIT
    port_t      port;
    logic       routed;
    vlan_op_e   vlan_op;
    vlan_op_e   vlan1_op;
    mpls_op_e   mpls_op;
    logic       trap_hdr;
    logic [5:0] delta;     // net length change in bytes, two's complement
    len_t       len_out;   // frame length after the edits
    logic [7:0] ttl_out;   // TTL, hop limit or MPLS TTL written (0 where none)
    vid_t       vid_out;   // outer VID after the edits (0 untagged, and on the CPU port)
  } trc_edit_t;

  typedef struct packed {  // TRC_TX
    port_t      port;
    len_t       len;
    logic       aborted;  // sent with tuser (abort), or cut by a reset of the port clock
    logic [1:0] cause;    // aborted: 0 frame marked in error, 1 port-clock reset, 2 tx disable
    ts_t        ts;       // core cycle of the record
  } trc_tx_t;

  // -----------------------------------------------------------------------------------------
  // Interrupt events: one-cycle pulses from the units into the control unit's status bits
  // -----------------------------------------------------------------------------------------
  typedef enum int unsigned {
    IRQ_ING_DROP      = 0,   // any ingress drop
    IRQ_PRS_MALFORMED = 1,   // parser marked a frame malformed
    IRQ_BM_EXHAUSTED  = 2,   // buffer exhausted in the middle of a frame
    IRQ_BM_NO_PD      = 3,   // no free packet descriptor
    IRQ_TA_TIMEOUT    = 4,   // table access timed out
    IRQ_INIT_DONE     = 5,   // hardware init sweep finished
    IRQ_PED_UNDERRUN  = 6,   // egress underrun (never expected)
    IRQ_RSV_TRAP      = 7,   // a frame was trapped to the CPU port
    IRQ_EM_LEARN_FAIL = 8,   // the learn engine found no free entry for a new address
    IRQ_EM_LEARN_NTF  = 9,   // learn-notify queue reached its programmed fill level
    IRQ_EM_AGE_OUT    = 10,  // the aging sweeper removed an entry (notify enabled)
    IRQ_LPM_DRAINED   = 11,  // every lookup that could see a replaced trie pointer has left
    IRQ_OBS_CAPTURE   = 12,  // capture buffer triggered (or filled, one-shot)
    IRQ_OBS_TRACE     = 13,  // a traced frame's last trace record was written
    IRQ_MCR_DROP      = 14   // the replicator dropped a copy
  } irq_bit_e;
  localparam int unsigned NUM_IRQ_EVT = 32;

endpackage : ita_pkg
