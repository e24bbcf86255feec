// ita_obs_pkg: counter tables of the observability unit (OBS): data layout, index layouts
// and the counter banks.
//
// Every counter entry is a 64-bit packet count and a 64-bit byte count. Table data (128 bits
// of ta_rsp_t.rdata, LSB first): bits 63:0 packets, bits 127:64 bytes, that is obs_cnt_t.
// Index layouts (ta_req_t.index; every bit above the layout must be zero):
//   TBL_OBS_PORT_CNT  {direction[4], port[3:0]}     direction ita_pkg::port_cnt_dir_e (0 rx,
//                                                   1 tx), port 0 to CFG.NPORTS (CPU port)
//   TBL_OBS_Q_CNT     {kind[8:7], queue id[6:0]}     kind ita_pkg::queue_cnt_kind_e (0 enqueue,
//                                                   1 dequeue, 2 drop), global queue id
//   TBL_OBS_DROP_CNT  {reason[4:0]}                 drop reason, 32 slots
// The tables are read only: a write is answered with err. ta_req_t.clr reads and clears.
package ita_obs_pkg;

  import ita_cfg_pkg::*;
  import ita_pkg::*;

  localparam int unsigned CNT_W = 64;  // counter width
  localparam int unsigned CNT_HALF_W = CNT_W / 2;  // one add stage

  typedef struct packed {
    logic [CNT_W-1:0] bytes;  // ta data bits 127:64
    logic [CNT_W-1:0] pkts;   // ta data bits 63:0
  } obs_cnt_t;

  // Index layouts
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

  // Counter banks: one RAM with its own update pipeline per event source. The drop-reason
  // table is the sum of two banks (ingress drops and pipeline drops), so that both sources
  // count in the same cycle.
  typedef enum int unsigned {
    BANK_RX        = 0,  // port rx, index port
    BANK_TX        = 1,  // port tx, index port
    BANK_ENQ       = 2,  // queue enqueue, index global queue id
    BANK_DEQ       = 3,  // queue dequeue
    BANK_QDROP     = 4,  // queue drop
    BANK_DROP_ING  = 5,  // drop reason, ingress
    BANK_DROP_CORE = 6   // drop reason, pipeline
  } obs_bank_e;
  localparam int unsigned NUM_BANKS = 7;

  // An access waits this many cycles for an idle slot of its bank, then claims one.
  localparam int unsigned CLAIM_WAIT = TA_CLAIM_WAIT;

  function automatic int unsigned bank_depth(cfg_t c, int unsigned b);
    case (b)
      BANK_RX, BANK_TX:               return all_ports(c);
      BANK_ENQ, BANK_DEQ, BANK_QDROP: return total_queues(c);
      default:                        return NUM_DROP_REASONS;
    endcase
  endfunction

  // Entries swept at init: the deepest bank.
  function automatic int unsigned sweep_depth(cfg_t c);
    int unsigned d;
    d = NUM_DROP_REASONS;
    if (all_ports(c) > d) d = all_ports(c);
    if (total_queues(c) > d) d = total_queues(c);
    return d;
  endfunction

endpackage : ita_obs_pkg
