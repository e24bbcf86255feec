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
// registers at its end.
// Latency: state updated at the end of the cycle of the request; o_q_pkts is registered;
// o_q_cells and o_port_cells are the count registers less the decrement of the cycle.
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
    // Status: packets per queue, cells per queue and per port
    output pd_cnt_t      [total_queues(CFG)-1:0] o_q_pkts,
    output cell_cnt_t    [total_queues(CFG)-1:0] o_q_cells,
    output cell_cnt_t    [   all_ports(CFG)-1:0] o_port_cells,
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

  if (!cfg_check(CFG) || (PDW > PD_W)) begin : g_cfg_error
    $error("ita_qm_queues: configuration not supported");
  end

  typedef logic [PDW-1:0] pdp_t;

  // Per-queue state, packed so that it is plainly flops.
  pdp_t      [ TQ-1:0] head_r;
  pdp_t      [ TQ-1:0] nhead_r;
  pdp_t      [ TQ-1:0] tail_r;
  pd_cnt_t   [ TQ-1:0] pkts_r;
  cell_cnt_t [ TQ-1:0] cells_r;
  pdp_t      [ TQ-1:0] head_nxt_a;
  pdp_t      [ TQ-1:0] nhead_nxt_a;
  pdp_t      [ TQ-1:0] tail_nxt_a;
  pd_cnt_t   [ TQ-1:0] pkts_nxt_a;
  cell_cnt_t [ TQ-1:0] cells_nxt_a;
  logic      [ TQ-1:0] head_we;  // the queue's head changes this cycle
  logic      [ TQ-1:0] nhead_we;  // ... its descriptor after the head
  logic      [ TQ-1:0] tail_we;  // ... its tail
  logic      [ TQ-1:0] enq_hit;  // enqueue to the queue this cycle
  logic      [ TQ-1:0] deq_hit;  // dequeue from the queue this cycle
  logic      [ TQ-1:0] dec_hit;  // cells of a packet dequeued from the queue two cycles ago
  logic      [ TQ-1:0] n0;  // the queue holds no packet
  logic      [ TQ-1:0] n1;  // ... one packet
  logic      [ TQ-1:0] ge3;  // ... three or more
  cell_cnt_t [NPA-1:0] pcells_r;
  pdp_t                deq_nhead_sel;
  cell_cnt_t           enq_cells;
  cell_cnt_t           dec_neg;
  cell_cnt_t           cells_diff;
  cell_cnt_t           cells_dec;
  cell_cnt_t           pcells_dec;
  logic      [PIW-1:0] dec_port;
  logic                pend_r;  // the link RAM data of this cycle is the next of pend_q_r's head
  qid_t                pend_q_r;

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
  // difference (operands of the per-queue adders), and the decremented queue's and port's
  // counts as the outputs show them in the decrement's cycle.
  assign enq_cells  = cell_cnt_t'(i_enq_ncells);
  assign dec_neg    = cell_cnt_t'(0) - cell_cnt_t'(i_dec_ncells);
  assign cells_diff = enq_cells + dec_neg;
  assign cells_dec  = cells_r[i_dec_q[QIW-1:0]] + dec_neg;
  assign pcells_dec = pcells_r[dec_port] + dec_neg;
  assign dec_port   = PIW'(i_dec_q >> QSW);

  for (genvar q = 0; q < TQ; q++) begin : g_q
    logic      e;
    logic      d;
    logic      dec;
    pd_cnt_t   n;
    pdp_t      nh_eff;
    pdp_t      head_nxt;
    pdp_t      nhead_nxt;
    pdp_t      tail_nxt;
    pd_cnt_t   pkts_nxt;
    cell_cnt_t cells_nxt;
    logic      link_hit;  // the link RAM data of this cycle is this queue's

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

    // One adder per queue: the operand is the enqueue's cells, the decrement's negative or
    // their difference, each formed once for all queues.
    assign cells_nxt = cells_r[q] + ((e && dec) ? cells_diff : e ? enq_cells : dec ? dec_neg : '0);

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
    assign cells_nxt_a[q] = cells_nxt;

    assign enq_hit[q] = e;
    assign deq_hit[q] = d;
    assign dec_hit[q] = dec;

    assign o_q_pkts[q] = pkts_r[q];
    assign o_q_cells[q] = dec ? cells_dec : cells_r[q];
  end

  // Cells per port: the same updates, summed over the port's queues (the global queue id's
  // high bits are the port).
  for (genvar p = 0; p < NPA; p++) begin : g_p
    logic e;
    logic dec;

    assign e   = i_enq_go && (32'(i_enq_q >> QSW) == p);
    assign dec = i_dec_vld && (32'(i_dec_q >> QSW) == p);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pcells_r[p] <= '0;
      end else if (e || dec) begin
        pcells_r[p] <= pcells_r[p] + ((e && dec) ? cells_diff : e ? enq_cells : dec_neg);
      end
    end

    assign o_port_cells[p] = dec ? pcells_dec : pcells_r[p];

    a_port_cells_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        e |-> (33'(pcells_r[p]) + 33'(i_enq_ncells) < 33'(1) << (CELL_W + 1)))
    else $error("ita_qm_queues: cell count of port %0d wraps", p);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkts_r  <= '0;
      cells_r <= '0;
    end else begin
      pkts_r  <= pkts_nxt_a;
      cells_r <= cells_nxt_a;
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
    o_ta_entry.cells = o_q_cells[i_ta_q[QIW-1:0]];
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
    // Copies of one multicast frame in one queue count its cells once each, so a queue may
    // hold more cells than the buffer; the count must not wrap.
    a_cells_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enq_hit[q] |-> (33'(cells_r[q]) + 33'(i_enq_ncells) < 33'(1) << (CELL_W + 1)))
    else $error("ita_qm_queues: cell count of queue %0d wraps", q);
    // An empty queue holds no cells once its last dequeue has been counted (two cycles).
    a_cells_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (pkts_r[q] == '0) && !$past(
        deq_hit[q]
    ) && !$past(
        deq_hit[q], 2
    ) |-> (o_q_cells[q] == '0))
    else $error("ita_qm_queues: empty queue %0d holds cells", q);
    a_dec_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dec_hit[q] |-> (cells_r[q] >= cell_cnt_t'(i_dec_ncells)))
    else $error("ita_qm_queues: queue %0d gives back more cells than it holds", q);
  end

endmodule : ita_qm_queues
