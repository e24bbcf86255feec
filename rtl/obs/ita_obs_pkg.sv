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
// clears (not with snap). The specification chapter "Observability unit" is the reference.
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

  // Watermark entry (TBL_OBS_WM data bits 31:0): occupancy counts in cells
  localparam int unsigned OCC_W = CELL_W + 1;
  typedef cell_cnt_t occ_t;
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

  // The histogram bank keeps only the 64-bit count.
  function automatic bit bank_has_bytes(int unsigned b);
    return b != BANK_HIST;
  endfunction

  // Entries swept at init: the deepest bank.
  function automatic int unsigned sweep_depth(cfg_t c);
    return total_queues(c) * HIST_BINS;
  endfunction

endpackage : ita_obs_pkg
