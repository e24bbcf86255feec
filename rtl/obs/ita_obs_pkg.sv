// ita_obs_pkg: counter tables of the observability unit (OBS): data layout, index layouts,
// the counter banks, the histogram and watermark tables and the control table.
//
// Every counter entry is a 64-bit packet count and a 64-bit byte count. Table data (128 bits
// of ta_rsp_t.rdata, LSB first): bits 63:0 packets, bits 127:64 bytes, that is obs_cnt_t.
// Index layouts (ta_req_t.index; every bit above the layout must be zero, except SNAP):
//   TBL_OBS_PORT_CNT     {snap[16], direction[4], port[3:0]}   direction port_cnt_dir_e
//   TBL_OBS_Q_CNT        {snap[16], kind[8:7], queue id[6:0]}  kind queue_cnt_kind_e
//   TBL_OBS_DROP_CNT     {snap[16], reason[4:0]}
//   TBL_OBS_MC_CNT       {snap[16], kind[8:7], queue id[6:0]}  kind mc_cnt_kind_e
//   TBL_OBS_MC_DROP  {snap[16], reason[4:0]}
//   TBL_OBS_EM_CNT       {snap[16], event[2:0]}                em_evt_e
//   TBL_OBS_HIST         {snap[16], queue id[9:3], bin[2:0]}
//   TBL_OBS_WM           {buffer[7], queue id[6:0]}            buffer 1: the whole buffer
//   TBL_OBS_CTRL         {entry[2:0]}                          0 snapshot, 1..7 bin edges
// The counter tables are read only: a write is answered with err. ta_req_t.clr reads and
// clears (not with snap). Capture buffer layouts at the end (TBL_OBS_CAP_CFG, _META, _BYTES).
// The specification chapter "Observability unit" is the reference.
package ita_obs_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  localparam int unsigned CNT_W = 64;  // counter width
  localparam int unsigned CNT_HALF_W = CNT_W / 2;  // one add stage

  typedef struct packed {
    logic [CNT_W-1:0] bytes;  // ta data bits 127:64
    logic [CNT_W-1:0] pkts;   // ta data bits 63:0
  } obs_cnt_t;

  // Entry index inside a bank (the histogram bank is the deepest: total queues x 8).
  localparam int unsigned OBS_IDX_W = QID_W + 3;

  // Event as a bank takes it: one event or a bulk event of one entry.
  typedef struct packed {
    logic                   vld;
    logic [OBS_IDX_W-1:0]   idx;
    logic [BULK_PKT_W-1:0]  pkts;
    logic [BULK_BYTE_W-1:0] bytes;
  } obs_evt_t;

  // Index layouts
  localparam int unsigned OBS_SNAP_BIT = 16;  // snapshot copy of a counter entry
  localparam int unsigned PCNT_PORT_LSB = 0;
  localparam int unsigned PCNT_PORT_W = PORT_W;
  localparam int unsigned PCNT_DIR_BIT = PORT_W;
  localparam int unsigned PCNT_IDX_W = PORT_W + 1;
  localparam int unsigned QCNT_QID_LSB = 0;
  localparam int unsigned QCNT_QID_W = QID_W;
  localparam int unsigned QCNT_KIND_LSB = QID_W;
  localparam int unsigned QCNT_KIND_W = 2;
  localparam int unsigned QCNT_IDX_W = QID_W + 2;
  localparam int unsigned DCNT_IDX_W = $clog2(NUM_DROP_REASONS);
  localparam int unsigned EMCNT_IDX_W = 3;
  localparam int unsigned NUM_EM_EVT = 1 << EMCNT_IDX_W;
  localparam int unsigned HIST_BIN_W = 3;
  localparam int unsigned HIST_BINS = 1 << HIST_BIN_W;
  localparam int unsigned HIST_EDGES = HIST_BINS - 1;
  localparam int unsigned HIST_IDX_W = QID_W + HIST_BIN_W;
  localparam int unsigned WM_BUF_BIT = QID_W;
  localparam int unsigned WM_IDX_W = QID_W + 1;
  localparam int unsigned CTRL_IDX_W = 3;

  // Replicator counter kinds (TBL_OBS_MC_CNT)
  typedef enum logic [1:0] {
    MCNT_COPY  = 2'd0,  // copy enqueued
    MCNT_QDROP = 2'd1   // copy dropped for its queue
  } mc_cnt_kind_e;

  // Watermark entry (TBL_OBS_WM data bits 31:0): occupancy counts in cells, each its 16-bit
  // field's width (a queue's occupancy saturated at the field's maximum)
  localparam int unsigned OCC_W = 16;
  typedef logic [OCC_W-1:0] occ_t;
  localparam int unsigned WM_MAX_LSB = 0;
  localparam int unsigned WM_CUR_LSB = 16;

  // Control table entry 0 (snapshot) fields
  localparam int unsigned CTRL_SNAP = 0;
  localparam int unsigned SNAP_BUSY_BIT = 0;
  localparam int unsigned SNAP_COUNT_LSB = 8;
  localparam int unsigned SNAP_COUNT_W = 8;
  localparam int unsigned SNAP_TS_LSB = 32;

  // Reset value of histogram bin edge e (0..6): 8 << e core cycles.
  function automatic ts_t hist_edge_reset(int unsigned e);
    return ts_t'(8) << e;
  endfunction

  // Counter banks: one RAM with its own update pipeline per event source. The drop-reason
  // table is the sum of two banks (ingress drops and pipeline drops), so that both sources
  // count in the same cycle.
  typedef enum int unsigned {
    BANK_RX        = 0,   // port rx, index port
    BANK_TX        = 1,   // port tx, index port
    BANK_ENQ       = 2,   // queue enqueue, index global queue id
    BANK_DEQ       = 3,   // queue dequeue
    BANK_QDROP     = 4,   // queue drop
    BANK_DROP_ING  = 5,   // drop reason, ingress (bulk events)
    BANK_DROP_CORE = 6,   // drop reason, pipeline
    BANK_MC_COPY   = 7,   // replicator copy enqueued, index global queue id
    BANK_MC_QDROP  = 8,   // replicator copy dropped for its queue
    BANK_MC_DROP   = 9,   // replicator copy dropped, index drop reason
    BANK_EM        = 10,  // exact-match maintenance, index em_evt_e
    BANK_HIST      = 11   // latency histogram, index {global queue id, bin}
  } obs_bank_e;
  localparam int unsigned NUM_BANKS = 12;

  // An access waits this many cycles for an idle slot of its bank, then claims one.
  localparam int unsigned CLAIM_WAIT = TA_CLAIM_WAIT;

  function automatic int unsigned bank_depth(cfg_t c, int unsigned b);
    case (b)
      BANK_RX, BANK_TX: return all_ports(c);
      BANK_ENQ, BANK_DEQ, BANK_QDROP, BANK_MC_COPY, BANK_MC_QDROP: return total_queues(c);
      BANK_EM: return NUM_EM_EVT;
      BANK_HIST: return total_queues(c) * HIST_BINS;
      default: return NUM_DROP_REASONS;
    endcase
  endfunction

  // Packet and byte widths of a bank's events: bulk events in the ingress drop bank; no bytes
  // in the maintenance and histogram banks.
  function automatic int unsigned bank_pkt_w(int unsigned b);
    return (b == BANK_DROP_ING) ? BULK_PKT_W : 1;
  endfunction

  function automatic int unsigned bank_byte_w(int unsigned b);
    case (b)
      BANK_DROP_ING: return BULK_BYTE_W;
      BANK_EM, BANK_HIST: return 1;
      default: return LEN_W;
    endcase
  endfunction

  // The histogram and maintenance banks keep only the 64-bit count: their events carry no
  // bytes, so their byte counts read zero without being stored.
  function automatic bit bank_has_bytes(int unsigned b);
    return (b != BANK_HIST) && (b != BANK_EM);
  endfunction

  // Words of a wide RAM of the unit (the counter and snapshot RAMs of a bank, the capture
  // metadata): its entries, or CNT_RAM_MIN_D for fewer entries (port and maintenance banks,
  // the Lab-min capture buffer). Register-file tiles hold 32 words; an array of a few words
  // of 64 or 128 bits would be flops with a write decoder and a read multiplexer per bit,
  // which take more cells than the tiles. The words past the entries are never addressed.
  localparam int unsigned CNT_RAM_MIN_D = 32;

  function automatic int unsigned ram_min_depth(int unsigned depth);
    return (depth < CNT_RAM_MIN_D) ? CNT_RAM_MIN_D : depth;
  endfunction

  // Entries of the deepest bank (the histogram bank).
  function automatic int unsigned deepest_bank_depth(cfg_t c);
    return total_queues(c) * HIST_BINS;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Capture buffer (specification, chapter "Observability unit", capture buffer)
  // -----------------------------------------------------------------------------------------
  localparam int unsigned CAP_REC_B = 128;  // bytes recorded of a frame, at most
  localparam int unsigned CAP_CHUNK_B = 16;  // bytes of one TBL_OBS_CAP_BYTES entry
  localparam int unsigned CAP_CHUNK_W = 3;  // chunk index bits: 8 chunks of a record
  localparam int unsigned CAP_TRIG_MAX = 4;  // trigger words of the largest configuration
  localparam int unsigned CAP_TS_CHK_W = 8;  // timestamp bits kept to check the join order
  localparam int unsigned CAP_SAT_W = 16;  // saturating not-recorded counts
  localparam int unsigned CAP_CNT_W = 32;  // records written, frames matched

  // TBL_OBS_CAP_CFG entries (index entry[5:0]) and their fields
  localparam int unsigned CAP_CFG_IDX_W = 6;
  localparam int unsigned CAP_E_CTRL = 0;
  localparam int unsigned CAP_E_STATUS = 1;
  localparam int unsigned CAP_E_CAPS = 2;
  localparam int unsigned CAP_E_TRIG = 16;  // 16 + 8 * word + part
  localparam int unsigned CAP_PARTS = 8;
  localparam int unsigned CAP_EN_BIT = 0;
  localparam int unsigned CAP_WRAP_BIT = 1;
  localparam int unsigned CAP_FREEZE_BIT = 2;
  localparam int unsigned CAP_WEN_LSB = 4;
  localparam int unsigned CAP_CLEAR_BIT = 8;

  // Trigger word parts: value and mask of the small fields, the MAC addresses, IP source and
  // IP destination.
  typedef enum logic [2:0] {
    CAP_P_SM_VAL  = 3'd0,
    CAP_P_SM_MSK  = 3'd1,
    CAP_P_MAC_VAL = 3'd2,
    CAP_P_MAC_MSK = 3'd3,
    CAP_P_IPS_VAL = 3'd4,
    CAP_P_IPS_MSK = 3'd5,
    CAP_P_IPD_VAL = 3'd6,
    CAP_P_IPD_MSK = 3'd7
  } cap_part_e;

  // Small fields of a trigger word (parts 0 and 1, data bits 93:0): decision fields from the
  // descriptor at the join, parse fields from the parse result.
  typedef struct packed {
    hdr_vec_t           present;   // 93:82 parse result
    logic [15:0]        l4_dport;  // 81:66 parse result
    logic [15:0]        l4_sport;  // 65:50 parse result
    logic [7:0]         ip_proto;  // 49:42 parse result
    vid_t               vid;       // 41:30 descriptor (ingress VLAN)
    logic [3:0]         trap;      // 29:26 descriptor trap reason
    logic [5:0]         drop;      // 25:20 drop reason at the join
    logic [1:0]         action;    // 19:18 descriptor action
    logic [GROUP_W-1:0] group;     // 17:8 descriptor group
    port_t              dst_port;  // 7:4 descriptor destination port
    port_t              src_port;  // 3:0 descriptor source port
  } cap_small_t;
  localparam int unsigned CAP_SMALL_W = $bits(cap_small_t);

  // MAC part (parts 2 and 3, data bits 95:0)
  typedef struct packed {
    mac_t sa;  // 95:48
    mac_t da;  // 47:0
  } cap_mac_t;
  localparam int unsigned CAP_MAC_W = $bits(cap_mac_t);

  // One trigger word: value and mask of every field
  typedef struct packed {
    cap_small_t   sm_val;
    cap_small_t   sm_msk;
    cap_mac_t     mac_val;
    cap_mac_t     mac_msk;
    logic [127:0] ips_val;
    logic [127:0] ips_msk;
    logic [127:0] ipd_val;
    logic [127:0] ipd_msk;
  } cap_trig_t;

  // Record metadata (TBL_OBS_CAP_META data, 128 bits)
  typedef struct packed {
    logic         valid;     // 127 the entry holds a record
    logic [5:0]   zero;      // 126:121
    logic         trace;     // 120
    logic [3:0]   words;     // 119:116 trigger words that matched
    trap_reason_e trap;      // 115:112
    drop_reason_e drop;      // 111:106 drop reason at the join
    group_t       group;     // 105:96
    port_t        dst_port;  // 95:92
    action_e      action;    // 91:90
    logic [7:0]   cap_len;   // 89:82 bytes recorded
    len_t         len;       // 81:68 descriptor length
    port_t        src_port;  // 67:64
    logic [15:0]  seq;       // 63:48 number among the matching frames since the last clear
    trace_id_t    trace_id;  // 47:32
    ts_t          ts;        // 31:0 ingress timestamp
  } cap_meta_t;

  // TBL_OBS_CAP_CFG entry 1 (status)
  typedef struct packed {
    logic [CAP_SAT_W-1:0] norec_slot;  // 127:112 matched without a slot
    logic [CAP_SAT_W-1:0] norec_full;  // 111:96 matched while stopped
    logic [CAP_CNT_W-1:0] matched;     // 95:64
    logic [CAP_CNT_W-1:0] written;     // 63:32
    logic [11:0]          zero;        // 31:20
    logic                 armed;       // 19
    logic                 triggered;   // 18
    logic                 stopped;     // 17
    logic                 wrapped;     // 16
    logic [15:0]          wptr;        // 15:0
  } cap_status_t;

  // What the decision match of a joined frame needs of the join (registered tap).
  typedef struct packed {
    port_t        src_port;
    port_t        dst_port;
    group_t       group;
    action_e      action;
    drop_reason_e drop;      // the join's drop reason (precedence of the buffer manager)
    trap_reason_e trap;
    vid_t         vid;
    len_t         len;       // descriptor length
    len_t         cnt_len;   // length counted from the words
    ts_t          ts;
    trace_id_t    trace_id;
    logic         trace;
  } cap_join_t;

  // Trigger words per configuration: four on the larger configurations, two on the smallest.
  // Spare record slots: DESC_CREDITS in every configuration, the frames that can be between
  // their first cell word and their join (each holds a parser credit), so that every frame
  // has a slot.
  // These functions read only the capture and core-width fields of the configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cap_trig_words(cfg_t c);
    return (c.CAPTURE >= 64) ? CAP_TRIG_MAX : 2;
  endfunction

  function automatic int unsigned cap_spare(cfg_t c);
    return DESC_CREDITS;
  endfunction

  // Core words of a record (the first CAP_REC_B bytes of a frame).
  function automatic int unsigned cap_words(cfg_t c);
    return CAP_REC_B / core_bytes(c);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage : ita_obs_pkg
