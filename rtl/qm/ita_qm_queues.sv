// ita_qm_queues: per-queue state of the queue manager in flops: head, descriptor after the
// head, tail, packets and cells, for every queue of every port (CPU port included).
//
// Function: one enqueue and one dequeue per cycle, on the same queue or not. Keeping the
// descriptor after the head lets back-to-back dequeues of one queue run without waiting for
// the link RAM: a dequeue moves the head to it and, while three or more packets are queued,
// reads the link RAM for the new one (the read lands next cycle and is forwarded to a
// dequeue of the same queue in that cycle). Same-queue cases in one cycle:
//   0 packets: the dequeue takes the packet being enqueued (bypass, the queue stays empty);
//   1 packet : head and tail become the new packet;
//   2 packets: head moves to the tail, the new packet is after it;
//   3 or more: head moves on, the new packet is the tail.
// Cells are added at the enqueue; a dequeued packet's cells (i_dec, two cycles after the
// dequeue, from a register) are subtracted from the outputs in that cycle and from the count
// registers at its end. Counts are exact (qm_cells_w bits); the admission's outputs saturate
// at qm_adm_sat (above every operand of the admission), the watermarks' at 32,767.
// Latency: state updated at the end of the cycle of the request; o_q_pkts is registered;
// o_q_cells, o_port_cells and o_q_cells_wm are the count registers less the decrement of the
// cycle.
// Handshakes: none; one enqueue and one dequeue per cycle, without ready.
module ita_qm_queues
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_qm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Enqueue
    input  logic                                 i_enq_go,
    input  qid_t                                 i_enq_q,
    input  logic         [       pdp_w(CFG)-1:0] i_enq_pd,
    input  logic         [           CELL_W-1:0] i_enq_ncells,
    output logic                                 o_enq_n0,      // no packet before
    output logic                                 o_enq_n1,      // one packet before
    output logic         [       pdp_w(CFG)-1:0] o_enq_tail,
    // Dequeue
    input  logic                                 i_deq_go,
    input  qid_t                                 i_deq_q,
    output logic                                 o_deq_n0,      // no packet before
    output logic                                 o_deq_ge2,     // two or more before
    output logic         [       pdp_w(CFG)-1:0] o_deq_head,
    output logic         [       pdp_w(CFG)-1:0] o_deq_nhead,
    output logic                                 o_link_re,     // next of new head
    // Link RAM read data (read of the previous cycle)
    input  logic         [       pdp_w(CFG)-1:0] i_link_rdata,
    // Cells of a dequeued packet, two cycles after its dequeue (a register)
    input  logic                                 i_dec_vld,
    input  qid_t                                 i_dec_q,
    input  logic         [           CELL_W-1:0] i_dec_ncells,
    // Status: packets per queue; cells per queue and per port for the admission (saturated at
    // qm_adm_sat), cells per queue for the watermarks and the table (saturated at 32,767)
    output pd_cnt_t      [total_queues(CFG)-1:0] o_q_pkts,
    output adm_cells_t   [total_queues(CFG)-1:0] o_q_cells,
    output adm_cells_t   [   all_ports(CFG)-1:0] o_port_cells,
    output cell_cnt_t    [total_queues(CFG)-1:0] o_q_cells_wm,
    // Table read
    input  qid_t                                 i_ta_q,
    output qm_ta_queue_t                         o_ta_entry
);

  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned PDW = pdp_w(CFG);
  localparam int unsigned QIW = $clog2(TQ);  // index bits of the queue arrays
  localparam int unsigned NPA = all_ports(CFG);
  localparam int unsigned QSW = qsel_w(CFG);  // queue bits of a global queue id
  localparam int unsigned PIW = $clog2(NPA);  // index bits of the port arrays
  localparam int unsigned NC = TQ + NPA;  // cell counts: every queue, then every port
  localparam int unsigned CW = qm_cells_w(CFG);  // bits of an exact cell count
  localparam int unsigned OW = $bits(cell_cnt_t);  // bits of an output count and an operand
  localparam int unsigned HW = (CW > OW) ? CW - OW : 0;  // count bits above OW (0: exact out)
  localparam int unsigned FRAME_CELLS = qm_frame_cells(CFG);  // cells of the largest frame
  localparam int unsigned CELLS_MAX = qm_cells_max(CFG);  // largest count
  localparam int unsigned FCW = $clog2(FRAME_CELLS + 1);  // bits of a packet's cells
  localparam cell_cnt_t SAT = '1;  // a watermark output at or above this shows this
  localparam int unsigned ADM_SAT = qm_adm_sat(CFG);  // an admission output at or above this
  localparam int unsigned AW = $clog2(ADM_SAT + 1);  // bits of an admission output's value
  localparam int unsigned DW = (CW > AW) ? CW : AW + 1;  // a count with zeros above CW
  localparam int unsigned WHW = DW - OW;  // bits of a padded count above a watermark output
  localparam int unsigned AHW = DW - AW;  // ... above an admission output

  // The operand of a count (enqueued cells less dequeued ones, each below 2^CELL_W) is a
  // two's complement of OW bits; the count's bits above OW change by one at most; CW bits
  // hold every count up to CELLS_MAX. The admission outputs' saturation is above every
  // operand of the admission and its value fits adm_cells_t; their low OW bits are the
  // watermark output's.
  localparam bit CNT_OK = (OW == CELL_W + 1) && (FRAME_CELLS < (1 << CELL_W)) &&
      (CW <= 32) && ((64'(1) << CW) > 64'(CELLS_MAX)) && (FCW <= OW) && (AW > OW) &&
      (AW <= $bits(
      adm_cells_t
  )) && (ADM_SAT > qm_adm_ref_max(
      CFG
  ));

  if (!cfg_check(CFG) || (PDW > PD_W) || !CNT_OK) begin : g_cfg_error
    $error("ita_qm_queues: configuration not supported");
  end

  typedef logic [PDW-1:0] pdp_t;
  typedef logic [CW-1:0] cnt_t;

  // Per-queue state, packed so that it is plainly flops.
  pdp_t [TQ-1:0] head_r;
  pdp_t [TQ-1:0] nhead_r;
  pdp_t [TQ-1:0] tail_r;
  pd_cnt_t [TQ-1:0] pkts_r;
  pdp_t [TQ-1:0] head_nxt_a;
  pdp_t [TQ-1:0] nhead_nxt_a;
  pdp_t [TQ-1:0] tail_nxt_a;
  pd_cnt_t [TQ-1:0] pkts_nxt_a;
  logic [TQ-1:0] head_we;  // the queue's head changes this cycle
  logic [TQ-1:0] nhead_we;  // ... its descriptor after the head
  logic [TQ-1:0] tail_we;  // ... its tail
  logic [TQ-1:0] enq_hit;  // enqueue to the queue this cycle
  logic [TQ-1:0] deq_hit;  // dequeue from the queue this cycle
  logic [TQ-1:0] dec_hit;  // cells of a packet dequeued from the queue two cycles ago
  logic [TQ-1:0] n0;  // the queue holds no packet
  logic [TQ-1:0] n1;  // ... one packet
  logic [TQ-1:0] ge3;  // ... three or more
  logic [NPA-1:0] penq_hit;  // enqueue to one of the port's queues this cycle
  logic [NPA-1:0] pdec_hit;  // cells of a packet dequeued from one of them two cycles ago
  pdp_t deq_nhead_sel;
  cnt_t [NC-1:0] cnt_r;  // cells of each queue, then of each port
  cnt_t [NC-1:0] cnt_nxt;
  logic [NC-1:0] cnt_inc;  // the count takes the enqueue's cells this cycle
  logic [NC-1:0] cnt_dec;  // ... gives back the decrement's cells this cycle
  adm_cells_t [NC-1:0] cnt_sat_adm;  // each count register, saturated at ADM_SAT
  cell_cnt_t [TQ-1:0] cnt_sat_wm;  // each queue's count register, saturated at SAT
  cnt_t [TQ-1:0] qcnt;
  cnt_t [NPA-1:0] pcnt;
  cell_cnt_t enq_cells;
  cell_cnt_t dec_neg;
  cell_cnt_t cells_diff;
  cnt_t [1:0] dsel;  // the decremented queue's count, its port's count
  logic [1:0][DW-1:0] dpad;  // ... with zeros above CW
  adm_cells_t [1:0] dsub_adm;  // ... less the decrement, low AW bits
  logic [1:0] dexact_adm;  // ... which is at most ADM_SAT: dsub_adm is the output
  logic dexact_wm;  // the queue's count less it is at most SAT
  logic [WHW-1:0] wm_hi;  // the queue's padded count above OW
  logic [PIW-1:0] dec_port;
  logic pend_r;  // the link RAM data of this cycle is the next of pend_q_r's head
  qid_t pend_q_r;

  // The packet-count cases of each queue are decoded from its register, then selected by the
  // request's queue id (a one-bit select instead of a count select and a compare).
  assign o_enq_n0 = n0[i_enq_q[QIW-1:0]];
  assign o_enq_n1 = n1[i_enq_q[QIW-1:0]];
  assign o_enq_tail = tail_r[i_enq_q[QIW-1:0]];
  assign o_deq_n0 = n0[i_deq_q[QIW-1:0]];
  assign o_deq_ge2 = !n0[i_deq_q[QIW-1:0]] && !n1[i_deq_q[QIW-1:0]];
  assign o_deq_head = head_r[i_deq_q[QIW-1:0]];
  assign deq_nhead_sel = nhead_r[i_deq_q[QIW-1:0]];
  assign o_deq_nhead = (pend_r && (pend_q_r == i_deq_q)) ? i_link_rdata : deq_nhead_sel;
  assign o_link_re = i_deq_go && ge3[i_deq_q[QIW-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else begin
      pend_r <= o_link_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_link_re) begin
      pend_q_r <= i_deq_q;
    end
  end

  // Cell-count terms formed once: the enqueue's cells, the decrement's negative and their
  // difference (operands of the per-count adders, OW-bit two's complement).
  assign enq_cells  = cell_cnt_t'(i_enq_ncells);
  assign dec_neg    = cell_cnt_t'(0) - cell_cnt_t'(i_dec_ncells);
  assign cells_diff = enq_cells + dec_neg;
  assign dec_port   = PIW'(i_dec_q >> QSW);

  for (genvar q = 0; q < TQ; q++) begin : g_q
    logic    e;
    logic    d;
    logic    dec;
    pd_cnt_t n;
    pdp_t    nh_eff;
    pdp_t    head_nxt;
    pdp_t    nhead_nxt;
    pdp_t    tail_nxt;
    pd_cnt_t pkts_nxt;
    logic    link_hit;  // the link RAM data of this cycle is this queue's

    assign e        = i_enq_go && (i_enq_q == qid_t'(q));
    assign d        = i_deq_go && (i_deq_q == qid_t'(q));
    assign dec      = i_dec_vld && (i_dec_q == qid_t'(q));
    assign n        = pkts_r[q];
    assign n0[q]    = (n == '0);
    assign n1[q]    = (n == pd_cnt_t'(1));
    assign ge3[q]   = (n >= pd_cnt_t'(3));
    assign link_hit = pend_r && (pend_q_r == qid_t'(q));
    assign nh_eff   = link_hit ? i_link_rdata : nhead_r[q];

    always_comb begin
      head_nxt  = head_r[q];
      nhead_nxt = nh_eff;
      tail_nxt  = tail_r[q];
      pkts_nxt  = n;
      if (e && !d) begin
        pkts_nxt = n + 1'b1;
        tail_nxt = i_enq_pd;
        if (n0[q]) begin
          head_nxt = i_enq_pd;
        end else if (n1[q]) begin
          nhead_nxt = i_enq_pd;
        end
      end else if (d && !e) begin
        pkts_nxt = n - 1'b1;
        head_nxt = nh_eff;
      end else if (e && d && !n0[q]) begin
        tail_nxt = i_enq_pd;
        if (n1[q]) begin
          head_nxt = i_enq_pd;
        end else begin
          head_nxt = nh_eff;
          if (!ge3[q]) begin
            nhead_nxt = i_enq_pd;
          end
        end
      end
    end

    // The pointers change only with a request on the queue, the head's successor also when
    // the link RAM data for this queue arrives (nh_eff); otherwise each next value is the
    // register itself.
    assign head_we[q] = e || d;
    assign nhead_we[q] = e || d || link_hit;
    assign tail_we[q] = e;

    assign head_nxt_a[q] = head_nxt;
    assign nhead_nxt_a[q] = nhead_nxt;
    assign tail_nxt_a[q] = tail_nxt;
    assign pkts_nxt_a[q] = pkts_nxt;

    assign enq_hit[q] = e;
    assign deq_hit[q] = d;
    assign dec_hit[q] = dec;

    assign o_q_pkts[q] = pkts_r[q];
  end

  // The global queue id's high bits are the port.
  for (genvar p = 0; p < NPA; p++) begin : g_p
    assign penq_hit[p] = i_enq_go && (32'(i_enq_q >> QSW) == p);
    assign pdec_hit[p] = i_dec_vld && (32'(i_dec_q >> QSW) == p);
  end

  // ---------------------------------------------------------------------------------------
  // Cell counts: one per queue and one per port (the sum over its queues), CW bits, exact
  // ---------------------------------------------------------------------------------------
  assign cnt_inc = {penq_hit, enq_hit};
  assign cnt_dec = {pdec_hit, dec_hit};
  assign qcnt = cnt_r[TQ-1:0];
  assign pcnt = cnt_r[NC-1:TQ];

  // One adder per count on the low OW bits, as wide as the operand. The bits above change by
  // the adder's carry less the operand's sign, so they are selected from the register, one
  // more and one less (formed from the register in parallel) by those two bits: the count's
  // width adds no carry path to the OW-bit add.
  for (genvar k = 0; k < NC; k++) begin : g_cnt
    cell_cnt_t op;

    assign op = (cnt_inc[k] && cnt_dec[k]) ? cells_diff : cnt_inc[k] ? enq_cells :
        cnt_dec[k] ? dec_neg : '0;

    if (HW == 0) begin : g_narrow
      // A count of CW <= OW bits: the sum taken modulo 2^CW (it never reaches 2^CW).
      assign cnt_nxt[k] = CW'(cell_cnt_t'(cnt_r[k]) + op);
    end else begin : g_wide
      logic [  OW:0] lo_sum;
      logic [HW-1:0] hi;
      logic [HW-1:0] hi_up;
      logic [HW-1:0] hi_dn;
      logic [HW-1:0] hi_nxt;

      assign lo_sum = {1'b0, cnt_r[k][OW-1:0]} + {1'b0, op};
      assign hi = cnt_r[k][CW-1:OW];
      assign hi_up = hi + 1'b1;
      assign hi_dn = hi - 1'b1;

      // Carry out and a positive operand: one more; no carry and a negative one: one less.
      assign hi_nxt = (lo_sum[OW] && !op[OW-1]) ? hi_up : (!lo_sum[OW] && op[OW-1]) ? hi_dn : hi;

      assign cnt_nxt[k] = {hi_nxt, lo_sum[OW-1:0]};
    end
  end

  // Each count register saturated for the outputs: at ADM_SAT (all ones in AW bits) for the
  // admission, at SAT (all ones in OW bits) for the watermarks, from the bits above.
  for (genvar k = 0; k < NC; k++) begin : g_sat
    logic [DW-1:0] c;

    assign c = DW'(cnt_r[k]);
    assign cnt_sat_adm[k] = (c[DW-1:AW] != '0) ? adm_cells_t'(ADM_SAT) : adm_cells_t'(c[AW-1:0]);

    if (k < TQ) begin : g_wm
      assign cnt_sat_wm[k] = (c[DW-1:OW] != '0) ? SAT : c[OW-1:0];
    end
  end

  // The decremented queue's and port's counts as the outputs show them in the decrement's
  // cycle. One subtractor each on the low OW bits gives the low bits of the outputs and a
  // borrow; bits AW-1:OW of an admission output are the count's, or one less (formed from the
  // selected register in parallel) on a borrow: one 2:1 select of those bits after the
  // subtractor. The count less the decrement d is below 2^W (W = OW: the watermark output;
  // W = AW: an admission output) when the count's bits above W are 0, or 1 with the bits
  // below W less than d; d is below 2^FCW, so that compare takes FCW bits and settles before
  // the subtractor: the saturation adds no level after the subtractor but the output select.
  assign dsel[0] = qcnt[i_dec_q[QIW-1:0]];
  assign dsel[1] = pcnt[dec_port];

  for (genvar j = 0; j < 2; j++) begin : g_dsub
    logic [   DW-1:0] d;
    logic [     OW:0] lo_diff;  // {borrow, low OW bits of the difference}
    logic [AW-OW-1:0] mid;
    logic [AW-OW-1:0] mid_dn;
    logic [  AHW-1:0] hi;

    assign dpad[j] = DW'(dsel[j]);
    assign d = dpad[j];
    assign lo_diff = {1'b0, d[OW-1:0]} - {1'b0, cell_cnt_t'(i_dec_ncells)};
    assign mid = d[AW-1:OW];
    assign mid_dn = mid - 1'b1;
    assign hi = d[DW-1:AW];
    assign dsub_adm[j] = adm_cells_t'({lo_diff[OW] ? mid_dn : mid, lo_diff[OW-1:0]});
    assign dexact_adm[j] = (hi == '0) || ((hi == AHW'(1)) && (d[AW-1:FCW] == '0) &&
        (d[FCW-1:0] < i_dec_ncells[FCW-1:0]));
  end

  // The queue's watermark output takes the low OW bits of its admission output's difference.
  assign wm_hi = dpad[0][DW-1:OW];
  assign dexact_wm = (wm_hi == '0) || ((wm_hi == WHW'(1)) && (dpad[0][OW-1:FCW] == '0) &&
      (dpad[0][FCW-1:0] < i_dec_ncells[FCW-1:0]));

  // A decremented count that does not fall below the saturation shows it, as its register
  // does.
  for (genvar q = 0; q < TQ; q++) begin : g_q_out
    assign o_q_cells[q] = (dec_hit[q] && dexact_adm[0]) ? dsub_adm[0] : cnt_sat_adm[q];
    assign o_q_cells_wm[q] = (dec_hit[q] && dexact_wm) ? dsub_adm[0][OW-1:0] : cnt_sat_wm[q];
  end

  for (genvar p = 0; p < NPA; p++) begin : g_p_out
    assign o_port_cells[p] = (pdec_hit[p] && dexact_adm[1]) ? dsub_adm[1] : cnt_sat_adm[TQ+p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkts_r <= '0;
      cnt_r  <= '0;
    end else begin
      pkts_r <= pkts_nxt_a;
      cnt_r  <= cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < TQ; q++) begin
      if (head_we[q]) begin
        head_r[q] <= head_nxt_a[q];
      end
      if (nhead_we[q]) begin
        nhead_r[q] <= nhead_nxt_a[q];
      end
      if (tail_we[q]) begin
        tail_r[q] <= tail_nxt_a[q];
      end
    end
  end

  always_comb begin
    o_ta_entry       = '0;
    o_ta_entry.head  = pd_ptr_t'(head_r[i_ta_q[QIW-1:0]]);
    o_ta_entry.nhead = pd_ptr_t'(nhead_r[i_ta_q[QIW-1:0]]);
    o_ta_entry.tail  = pd_ptr_t'(tail_r[i_ta_q[QIW-1:0]]);
    o_ta_entry.pkts  = pkts_r[i_ta_q[QIW-1:0]];
    o_ta_entry.cells = o_q_cells_wm[i_ta_q[QIW-1:0]];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_enq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enq_go |-> (32'(i_enq_q) < TQ))
  else $error("ita_qm_queues: enqueue to queue id %0d out of range", i_enq_q);
  a_deq_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_go |-> (32'(i_deq_q) < TQ))
  else $error("ita_qm_queues: dequeue from queue id %0d out of range", i_deq_q);
  a_ta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_ta_q) < TQ)
  else $error("ita_qm_queues: table index out of range");

  for (genvar q = 0; q < TQ; q++) begin : g_q_assert
    a_deq_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deq_hit[q] |-> (pkts_r[q] != '0) || enq_hit[q])
    else $error("ita_qm_queues: dequeue of empty queue %0d", q);
    a_pkts_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(pkts_r[q]) <= CFG.NPDS)
    else $error("ita_qm_queues: queue %0d holds more packets than descriptors", q);
    // An empty queue holds no cells once its last dequeue has been counted (two cycles).
    a_cells_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (pkts_r[q] == '0) && !$past(
        deq_hit[q]
    ) && !$past(
        deq_hit[q], 2
    ) |-> (o_q_cells[q] == '0))
    else $error("ita_qm_queues: empty queue %0d holds cells", q);
  end

  // A packet has at most the largest frame's cells: the counts' width and the outputs'
  // saturation compare rest on it.
  a_enq_ncells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_go |-> (32'(i_enq_ncells) <= FRAME_CELLS))
  else $error("ita_qm_queues: enqueue of %0d cells, more than the largest frame", i_enq_ncells);
  a_dec_ncells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_vld |-> (32'(i_dec_ncells) <= FRAME_CELLS))
  else $error("ita_qm_queues: decrement of %0d cells, more than the largest frame", i_dec_ncells);

  // Every count (queues, then ports): the next value is the exact sum, within CELLS_MAX
  // (copies of a multicast frame count its cells once each, so a count may exceed the
  // buffer), and never below zero; each admission output is the count less the cycle's
  // decrement, saturated at ADM_SAT, and each queue's watermark output the same saturated at
  // SAT.
  for (genvar k = 0; k < NC; k++) begin : g_cnt_assert
    logic       [33:0] exact_nxt;  // a value below zero reads far above CELLS_MAX
    logic       [32:0] now;
    adm_cells_t        out;

    if (k < TQ) begin : g_q
      assign out = o_q_cells[k];

      a_wm_out_sat :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_q_cells_wm[k] == ((now >= 33'(SAT)) ? SAT : cell_cnt_t'(now)))
      else $error("ita_qm_queues: watermark output of queue %0d is not its count saturated", k);
    end else begin : g_p
      assign out = o_port_cells[k-TQ];
    end

    assign exact_nxt = 34'(cnt_r[k]) + (cnt_inc[k] ? 34'(i_enq_ncells) : 34'(0)) -
        (cnt_dec[k] ? 34'(i_dec_ncells) : 34'(0));
    assign now = 33'(cnt_r[k]) - (cnt_dec[k] ? 33'(i_dec_ncells) : 33'(0));

    a_dec_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cnt_dec[k] |-> (33'(cnt_r[k]) >= 33'(i_dec_ncells)))
    else $error("ita_qm_queues: cell count %0d gives back more cells than it holds", k);
    a_cnt_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (exact_nxt <= 34'(CELLS_MAX)) && (34'(cnt_nxt[k]) == exact_nxt))
    else $error("ita_qm_queues: cell count %0d (queues, then ports) leaves its range", k);
    a_cnt_out_sat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        33'(out) == ((now >= 33'(ADM_SAT)) ? 33'(ADM_SAT) : now))
    else $error("ita_qm_queues: admission output of cell count %0d is not the count saturated", k);
  end

endmodule : ita_qm_queues
