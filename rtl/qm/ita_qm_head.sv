// ita_qm_head: the head descriptor of every queue for the dequeue response, off the descriptor
// RAM's read path.
//
// Function: each queue's head (the oldest packet not yet dequeue-requested) is held in one
// place at a time: the enqueue stage (a packet that became the head when enqueued), a refill
// read of the descriptor RAM in flight (stages R1, R2, R3), or the head store: two register
// files of one entry per queue, A written from the enqueue stage, B from the refill landing
// register (R3), with a flag per queue for the one that holds it. A dequeue in cycle t takes
// the head from its place; the response data is formed in t+1 (o_d1_pkt): from the head
// store's read of t, from the refill data landing in t+1 (a refill issued in t-1), from the
// landing register (issued in t-2), or from a register loaded in t (the bypass, the enqueue
// stage, a refill issued in t-3). A dequeue consumes the place it takes; a write of a
// consumed place into the store is left out.
// Latency: o_d1_pkt in the cycle after the dequeue; i_land_pkt two cycles after i_rf_go.
// Handshakes: none. Exactly one place holds a dequeued queue's head (asserted).
module ita_qm_head
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_qm_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic    i_clk,
    input  logic    i_rst_n,
    // Enqueue stage (the cycle after the enqueue): a packet that became its queue's head
    input  logic    i_e_head,
    input  qid_t    i_e_q,
    input  qm_pkt_t i_e_pkt,
    // Dequeue of this cycle; i_bypass: it takes the packet being enqueued (i_enq_pkt)
    input  logic    i_deq_vld,
    input  qid_t    i_deq_q,
    input  logic    i_bypass,
    input  qm_pkt_t i_enq_pkt,
    // Refill: the dequeue of this cycle makes the descriptor after the head the new head,
    // read from the descriptor RAM; its data lands two cycles later
    input  logic    i_rf_go,
    input  qm_pkt_t i_land_pkt,
    // The dequeued head, in the cycle after the dequeue
    output qm_pkt_t o_d1_pkt
);

  localparam int unsigned TQ = total_queues(CFG);
  localparam int unsigned QIW = $clog2(TQ);
  // Store depth: every queue-id value of QIW bits, so that a read address is always in range
  // (a request before reset leaves may carry any id); the tiles are as deep either way.
  localparam int unsigned SD = 1 << QIW;
  localparam int unsigned PKTW = $bits(qm_pkt_t);

  typedef logic [QIW-1:0] qix_t;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic    [TQ-1:0] hv_r;  // the head store holds the queue's head
  logic    [TQ-1:0] hb_r;  // ... in register file B (else A)
  // Refill stages: R1 (bank access), R2 (data landing), R3 (landing register)
  logic             r1_vld_r;
  logic             r1_cur_r;  // still the queue's head (no dequeue consumed it)
  qid_t             r1_q_r;
  logic             r2_vld_r;
  logic             r2_cur_r;
  qid_t             r2_q_r;
  logic             r3_vld_r;
  logic             r3_cur_r;
  qid_t             r3_q_r;
  qm_pkt_t          land_r;
  // Places of the dequeued queue's head
  logic             s_e;
  logic             s_r1;
  logic             s_r2;
  logic             s_r3;
  logic             s_st;
  // Consumed this cycle
  logic             e_take;
  logic             r1_take;
  logic             r2_take;
  logic             r3_take;
  // Head store
  logic             wa;
  logic             wb;
  qm_pkt_t          rd_a;
  qm_pkt_t          rd_b;
  // Response stage
  logic             d1_live_r;  // from the landing data
  logic             d1_land_r;  // from the landing register
  logic             d1_st_r;  // from the head store
  logic             d1_b_r;  // ... register file B
  qm_pkt_t          d1_pkt_r;  // otherwise from this register

  // ---------------------------------------------------------------------------------------
  // Where the dequeued queue's head is
  // ---------------------------------------------------------------------------------------
  assign s_e = i_e_head && (i_e_q == i_deq_q);
  assign s_r1 = r1_vld_r && r1_cur_r && (r1_q_r == i_deq_q);
  assign s_r2 = r2_vld_r && r2_cur_r && (r2_q_r == i_deq_q);
  assign s_r3 = r3_vld_r && r3_cur_r && (r3_q_r == i_deq_q);
  assign s_st = hv_r[qix_t'(i_deq_q)];

  assign e_take = i_deq_vld && !i_bypass && s_e;
  assign r1_take = i_deq_vld && !i_bypass && s_r1;
  assign r2_take = i_deq_vld && !i_bypass && s_r2;
  assign r3_take = i_deq_vld && !i_bypass && s_r3;

  // ---------------------------------------------------------------------------------------
  // Refill stages
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_vld_r <= 1'b0;
      r2_vld_r <= 1'b0;
      r3_vld_r <= 1'b0;
    end else begin
      r1_vld_r <= i_rf_go;
      r2_vld_r <= r1_vld_r;
      r3_vld_r <= r2_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rf_go) begin
      r1_q_r   <= i_deq_q;
      r1_cur_r <= 1'b1;
    end
    if (r1_vld_r) begin
      r2_q_r   <= r1_q_r;
      r2_cur_r <= r1_cur_r && !r1_take;
    end
    if (r2_vld_r) begin
      r3_q_r   <= r2_q_r;
      r3_cur_r <= r2_cur_r && !r2_take;
      land_r   <= i_land_pkt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Head store: A from the enqueue stage, B from the landing register, unless consumed now
  // ---------------------------------------------------------------------------------------
  assign wa = i_e_head && !e_take;
  assign wb = r3_vld_r && r3_cur_r && !r3_take;

  ita_ram_1r1w #(
      .W(PKTW),
      .D(SD)
  ) u_store_a (
      .i_clk  (i_clk),
      .i_re   (i_deq_vld),
      .i_raddr(qix_t'(i_deq_q)),
      .o_rdata(rd_a),
      .i_we   (wa),
      .i_waddr(qix_t'(i_e_q)),
      .i_wdata(i_e_pkt)
  );

  ita_ram_1r1w #(
      .W(PKTW),
      .D(SD)
  ) u_store_b (
      .i_clk  (i_clk),
      .i_re   (i_deq_vld),
      .i_raddr(qix_t'(i_deq_q)),
      .o_rdata(rd_b),
      .i_we   (wb),
      .i_waddr(qix_t'(r3_q_r)),
      .i_wdata(land_r)
  );

  // A dequeue leaves the store without the queue's head (its successor is in the enqueue
  // stage or a refill); a write puts it there.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hv_r <= '0;
    end else begin
      for (int unsigned q = 0; q < TQ; q++) begin
        if (i_deq_vld && (qix_t'(i_deq_q) == qix_t'(q))) begin
          hv_r[q] <= 1'b0;
        end else if ((wa && (qix_t'(i_e_q) == qix_t'(q))) ||
                     (wb && (qix_t'(r3_q_r) == qix_t'(q)))) begin
          hv_r[q] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned q = 0; q < TQ; q++) begin
      if (wa && (qix_t'(i_e_q) == qix_t'(q))) begin
        hb_r[q] <= 1'b0;
      end else if (wb && (qix_t'(r3_q_r) == qix_t'(q))) begin
        hb_r[q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response stage
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d1_live_r <= 1'b0;
      d1_land_r <= 1'b0;
      d1_st_r   <= 1'b0;
    end else begin
      d1_live_r <= r1_take;
      d1_land_r <= r2_take;
      d1_st_r   <= i_deq_vld && !i_bypass && s_st;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_deq_vld) begin
      d1_b_r <= hb_r[qix_t'(i_deq_q)];
    end
    if (i_deq_vld && (i_bypass || s_e || s_r3)) begin
      d1_pkt_r <= i_bypass ? i_enq_pkt : s_e ? i_e_pkt : land_r;
    end
  end

  always_comb begin
    if (d1_live_r) begin
      o_d1_pkt = i_land_pkt;
    end else if (d1_land_r) begin
      o_d1_pkt = land_r;
    end else if (d1_st_r) begin
      o_d1_pkt = d1_b_r ? rd_b : rd_a;
    end else begin
      o_d1_pkt = d1_pkt_r;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_vld && !i_bypass |-> 32'(s_e) + 32'(s_r1) + 32'(s_r2) + 32'(s_r3) + 32'(s_st) == 1)
  else $error("ita_qm_head: dequeued head of queue %0d not in exactly one place", i_deq_q);
  a_bypass_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_deq_vld && i_bypass |-> !(s_e || s_r1 || s_r2 || s_r3 || s_st))
  else $error("ita_qm_head: bypass dequeue of queue %0d that holds a head", i_deq_q);
  a_rf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rf_go |-> i_deq_vld && !i_bypass)
  else $error("ita_qm_head: refill without a dequeue");
  a_store_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wa && wb |-> qix_t'(i_e_q) != qix_t'(r3_q_r))
  else $error("ita_qm_head: two heads of queue %0d written in one cycle", i_e_q);

endmodule : ita_qm_head
