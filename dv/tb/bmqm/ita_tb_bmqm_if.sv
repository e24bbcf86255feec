// ita_tb_bmqm_if: every signal between the BM/QM testbench and the buffer manager, the
// replicator and the queue manager (and those between BM and the replicator, observed), sized
// for the largest configuration (a narrower configuration uses the low bits).
//
// Function: the bench plays the parser (core bus), the resolver (descriptors and credits),
// the scheduler (dequeue requests), the dispatcher (cell reads), the editor's drop events and
// the table-access master; it drives those inputs on the falling edge of clk and samples the
// units' outputs there. The probe counters come from ita_tb_bmqm_probe.
interface ita_tb_bmqm_if (
    input logic clk
);
  import ita_cfg_pkg::*;
  import ita_pkg::*;

  logic                            rst_n;
  longint                          cyc;  // core cycle count (also the timestamp)
  // Core bus (parser to BM)
  logic                            vld;
  logic                            rdy;
  logic         [8*MAX_CORE_B-1:0] data;
  core_ctl_t                       ctl;
  // Descriptors (resolver to BM), credits back
  logic                            desc_vld;
  pkt_desc_t                       desc;
  logic                            res_credit;
  // BM to QM (observed)
  enq_req_t                        enq;
  pd_cnt_t                         pd_free;
  // Scheduler and dispatcher
  deq_req_t                        deq;
  deq_rsp_t                        deq_rsp;
  pd_cnt_t      [  (1<<QID_W)-1:0] q_pkts;
  cell_rd_req_t                    rd_req;
  cell_rd_rsp_t                    rd_rsp;
  logic         [8*MAX_CORE_B-1:0] rd_data;
  logic                            rd_hold;  // BM's read hold: no cell read in the next cycle
  logic                            deq_hold;  // QM's dequeue hold: no dequeue in the next cycle
  // Multicast: BM's join to the replicator, the replicator's copy requests and their results
  mc_frame_t                       mc_frm;
  logic                            mc_frm_rdy;
  mc_copy_req_t                    mc_copy;
  logic                            mc_copy_rdy;
  mc_copy_res_t                    mc_res;
  cell_cnt_t                       buf_used;  // BM's used cells (to OBS at the top level)
  // Table access
  ta_req_t                         ta_req;
  ta_rsp_t                         bm_ta_rsp;
  ta_rsp_t                         qm_ta_rsp;
  ta_rsp_t                         mcr_ta_rsp;
  // Events and interrupt pulses
  cnt_evt_t                        evt_qdrop;
  cnt_evt_t                        evt_drop_core;
  cnt_evt_t                        evt_drop_ped;
  logic                            drop_ped_busy;
  cnt_evt_t                        evt_enq;
  cnt_evt_t                        evt_deq;
  logic                            irq_exhausted;
  logic                            irq_no_pd;
  logic                            bm_init_done;
  logic                            qm_init_done;
  logic                            mcr_init_done;
  cnt_evt_t                        evt_mc_copy;
  cnt_evt_t                        evt_mc_qdrop;
  cnt_evt_t                        evt_mc_drop;
  logic                            irq_mcr_drop;
  // Bank-rule probe: violations and the cases it saw
  int unsigned                     pr_err;
  int unsigned                     pr_wr_beside_rd;  // cell write beside a read of the other bank
  int unsigned                     pr_held;  // cycles a write was held back
  int unsigned                     pr_held_max;  // longest run of cycles one write was held back
  int unsigned                     pr_held_win;  // held write took a new read's bank
  int unsigned                     pr_queued;  // new reads queued for one cycle
  int unsigned                     pr_pref;  // writes without reads checked on the count rule
  int unsigned                     pr_short;  // cells written with fewer words than a cell
  int unsigned                     pr_writes;  // cell writes
  int unsigned                     pr_ta_claims;  // table accesses that took a bank (checked)
endinterface : ita_tb_bmqm_if
