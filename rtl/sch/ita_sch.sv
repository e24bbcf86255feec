// ita_sch: egress scheduler, one dequeue decision per cycle over all ports.
//
// Function: per port a queue stage (ita_sch_qlevel: strict priority over the port's queues in
// this release) and a port stage: a port is eligible when a queue holds a packet not yet
// requested, it holds a dequeue credit (a free descriptor slot at the dispatcher) and its
// pause level is low; a round robin over the eligible ports (MAC ports and the CPU port)
// issues one dequeue request per cycle. Pause acts at frame boundaries: a paused port gets no
// new request, frames already requested complete. Work-conserving: whenever a port is
// eligible, a request is issued that cycle.
// Latency: i_q_pkts to o_deq_req 2 cycles (queue stage 1, port stage 1); i_credit_ret and
// i_pause to a request 1 cycle after the credit counter or pause flop changed.
// Handshakes: o_deq_req has no ready (the queue manager takes one per cycle). A port decided
// in cycle t is not decided in t+1, so the queue stage's registered choice is never stale.
// Tables: TBL_SCH_PORT and TBL_SCH_QUEUE, read-only status, answered the cycle after the
// request pulse.
module ita_sch
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NP = all_ports(CFG),
    localparam int unsigned NQ = total_queues(CFG)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Queue occupancy from the queue manager, per global queue id (port * NQUEUES + queue):
    // packets enqueued and not yet dequeue-requested, updated the cycle after each enqueue
    // and each dequeue request
    input  q_pkts_t  [NQ-1:0] i_q_pkts,
    // Dispatcher: one pulse per freed descriptor slot, per port
    input  logic     [NP-1:0] i_credit_ret,
    // Dispatcher: pause level per port, synchronized into core_clk (CPU port: 0)
    input  logic     [NP-1:0] i_pause,
    // Dequeue requests to the queue manager
    output deq_req_t          o_deq_req,
    // Table access
    input  ta_req_t           i_ta_req,
    output ta_rsp_t           o_ta_rsp
);

  localparam int unsigned QPP = CFG.NQUEUES;
  localparam int unsigned PIW = (NP > 1) ? $clog2(NP) : 1;

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_sch: configuration CFG fails cfg_check");
  end
  if (PED_DESC_SLOTS < 1 || PED_DESC_SLOTS > 15) begin : g_slots_error
    $error("ita_sch: PED_DESC_SLOTS must be 1 to 15 (4-bit credit field)");
  end

  // -----------------------------------------------------------------------------------------
  // Queue stage per port
  // -----------------------------------------------------------------------------------------
  deq_req_t                   req_r;  // the request on the output this cycle
  logic     [NP-1:0]          last_gnt_r;  // port of that request, one-hot
  logic     [NP-1:0][QPP-1:0] req_hit;
  logic     [NP-1:0]          has;
  queue_t   [NP-1:0]          queue;
  logic     [NP-1:0][QPP-1:0] q_avail;
  logic     [NP-1:0][QPP-1:0] q_sel;

  for (genvar p = 0; p < NP; p++) begin : g_port
    always_comb begin
      for (int unsigned q = 0; q < QPP; q++) begin
        req_hit[p][q] = req_r.vld && (req_r.port == port_t'(p)) && (req_r.queue == queue_t'(q));
      end
    end

    ita_sch_qlevel #(
        .CFG(CFG)
    ) u_qlevel (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_q_pkts (i_q_pkts[p*QPP+:QPP]),
        .i_req_hit(req_hit[p]),
        .o_has    (has[p]),
        .o_queue  (queue[p]),
        .o_q_avail(q_avail[p]),
        .o_q_sel  (q_sel[p])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Dequeue credits per port
  // -----------------------------------------------------------------------------------------
  logic [ NP-1:0]                   cred_avail;
  logic [ NP-1:0][SCH_CREDIT_W-1:0] cred_count;
  logic [ NP-1:0]                   gnt;
  logic [PIW-1:0]                   gnt_idx;
  logic                             gnt_vld;

  for (genvar p = 0; p < NP; p++) begin : g_credit
    ita_credit_cnt #(
        .MAX(PED_DESC_SLOTS),
        .CW (SCH_CREDIT_W)
    ) u_credit (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_take (gnt[p]),
        .i_give (i_credit_ret[p]),
        .o_avail(cred_avail[p]),
        .o_count(cred_count[p])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Port stage: round robin over the eligible ports
  // -----------------------------------------------------------------------------------------
  logic [NP-1:0] ready;  // has data, holds a credit, not paused
  logic [NP-1:0] elig;  // ... and not decided in the previous cycle

  assign ready = has & cred_avail & ~i_pause;
  assign elig  = ready & ~last_gnt_r;

  ita_rr_arb #(
      .N (NP),
      .IW(PIW)
  ) u_port_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (elig),
      .i_take   (1'b1),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.vld  <= 1'b0;
      last_gnt_r <= '0;
    end else begin
      req_r.vld  <= gnt_vld;
      last_gnt_r <= gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt_vld) begin
      req_r.port  <= port_t'(gnt_idx);
      req_r.queue <= queue[gnt_idx];
    end
  end

  assign o_deq_req = req_r;

  // -----------------------------------------------------------------------------------------
  // Table access: read-only status
  // -----------------------------------------------------------------------------------------
  ta_rsp_t           ta_rsp_r;
  ta_rsp_t           ta_rsp_nxt;
  sch_port_status_t  port_st;
  sch_queue_status_t queue_st;
  logic              port_hit;  // index is a port
  logic              queue_hit;  // index is a queue

  always_comb begin
    port_st   = '0;
    queue_st  = '0;
    port_hit  = 1'b0;
    queue_hit = 1'b0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (i_ta_req.index == TA_INDEX_W'(p)) begin
        port_hit         = 1'b1;
        port_st.credits  = 4'(cred_count[p]);
        port_st.pause    = i_pause[p];
        port_st.has_data = has[p];
        port_st.eligible = ready[p];
      end
      for (int unsigned q = 0; q < QPP; q++) begin
        if (i_ta_req.index == TA_INDEX_W'(p * QPP + q)) begin
          queue_hit          = 1'b1;
          queue_st.has_pkt   = q_avail[p][q];
          queue_st.sp_member = 1'b1;
          queue_st.selected  = q_sel[p][q];
        end
      end
    end
  end

  always_comb begin
    ta_rsp_nxt = '0;
    if (i_ta_req.vld && (i_ta_req.table_id == TBL_SCH_PORT)) begin
      ta_rsp_nxt.vld   = 1'b1;
      ta_rsp_nxt.tag   = i_ta_req.tag;
      ta_rsp_nxt.err   = i_ta_req.wr || !port_hit;
      ta_rsp_nxt.rdata = (i_ta_req.wr || !port_hit) ? '0 : port_st;
    end else if (i_ta_req.vld && (i_ta_req.table_id == TBL_SCH_QUEUE)) begin
      ta_rsp_nxt.vld   = 1'b1;
      ta_rsp_nxt.tag   = i_ta_req.tag;
      ta_rsp_nxt.err   = i_ta_req.wr || !queue_hit;
      ta_rsp_nxt.rdata = (i_ta_req.wr || !queue_hit) ? '0 : queue_st;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_rsp_r <= '0;
    end else begin
      ta_rsp_r <= ta_rsp_nxt;
    end
  end

  assign o_ta_rsp = ta_rsp_r;

  // Both tables are read-only status: write data and read-and-clear have no use.
  logic unused_ta;
  assign unused_ta = ^{i_ta_req.clr, i_ta_req.wdata};

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // In the cycle a request is on the output the queue manager has counted every earlier
  // request and not yet this one: the queue must still hold at least one packet.
  a_deq_has_pkt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_deq_req.vld |-> (i_q_pkts[int'(o_deq_req.port)*QPP+int'(o_deq_req.queue)] != '0))
  else $error("ita_sch: dequeue request for a queue with no packet left");

  a_deq_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_deq_req.vld |-> (int'(o_deq_req.port) < NP) && (int'(o_deq_req.queue) < QPP))
  else $error("ita_sch: dequeue request out of range");

  a_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_deq_req.vld && $past(
      o_deq_req.vld
  ) |-> (o_deq_req.port != $past(
      o_deq_req.port
  )))
  else $error("ita_sch: same port decided in two consecutive cycles");

  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (elig != '0) |=> o_deq_req.vld)
  else $error("ita_sch: an eligible port was not served");

  a_gnt_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gnt & ~(has & cred_avail & ~i_pause)) == '0)
  else $error("ita_sch: grant to a port without data, credit or with pause");

  a_last_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(last_gnt_r))
  else $error("ita_sch: previous grant not one-hot");

  a_ta_rsp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_rsp.vld |=> !o_ta_rsp.vld)
  else $error("ita_sch: table-access response longer than one cycle");

  // Fairness of the round robin: an eligible port is decided within all_ports - 1 cycles.
  // Counters for the assertion only: simulation keeps them, synthesis has no use for them.
`ifndef SYNTHESIS
  logic [7:0] wait_sh_r[NP];

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (!i_rst_n || !elig[p] || gnt[p]) begin
        wait_sh_r[p] <= '0;
      end else begin
        wait_sh_r[p] <= wait_sh_r[p] + 8'd1;
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_wait_check
    a_port_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        elig[p] && !gnt[p] |-> (32'(wait_sh_r[p]) < NP - 1))
    else $error("ita_sch: eligible port %0d waited %0d cycles", p, wait_sh_r[p]);
  end
`endif

endmodule : ita_sch
