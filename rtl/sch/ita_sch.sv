// ita_sch: egress scheduler, one dequeue decision per cycle over all ports.
//
// Function: per port a queue stage (ita_sch_qlevel: queue shapers, strict-priority group above
// the DWRR group) and a port stage: a port is ready when its queue stage holds a choice, it
// holds a dequeue credit (a free descriptor slot at the dispatcher), its pause level is low,
// its port shaper is open and it is not busy; a round robin over the ready ports (MAC ports and
// the CPU port) issues one dequeue request per cycle. Each decision keeps its port busy for
// SCH_BUSY cycles, until the charge of the dequeued frame (its length, from the queue
// manager's dequeue response) is in the port's shaper and deficit state. Pause acts at frame
// boundaries. Work-conserving: whenever a port is ready, a request is issued that cycle.
// Latency: i_q_pkts to o_deq_req 2 cycles; decision in d, o_deq_req in d+1, dequeue response
// in d+1+DEQ_LAT, charge captured at its end and applied in d+2+DEQ_LAT, port ready again in
// d+SCH_BUSY+1.
// Handshakes: o_deq_req has no ready (the queue manager takes one per cycle); i_deq_rsp
// arrives exactly DEQ_LAT cycles after each request (asserted).
// Tables: TBL_SCH_QUEUE, TBL_SCH_PORT (configuration), TBL_SCH_STATE (state snapshot),
// answered the cycle after the request pulse (ita_sch_ta).
module ita_sch
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    parameter int unsigned DEQ_LAT = 2,  // queue manager: dequeue request to response, cycles
    localparam int unsigned NP = all_ports(CFG),
    localparam int unsigned NQ = total_queues(CFG)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Queue occupancy from the queue manager, per global queue id (port * NQUEUES + queue):
    // packets enqueued and not yet dequeue-requested, updated the cycle after each enqueue
    // and each dequeue request
    input  q_pkts_t  [NQ-1:0] i_q_pkts,
    // Dequeue response of the queue manager: the dequeued frame's length for the charges
    input  deq_rsp_t          i_deq_rsp,
    // Dispatcher: one pulse per freed descriptor slot, per port
    input  logic     [NP-1:0] i_credit_ret,
    // Dispatcher: pause level per port, synchronized into core_clk (CPU port: 0)
    input  logic     [NP-1:0] i_pause,
    // Queue manager: no dequeue request in the next cycle (a waiting descriptor read claims
    // the descriptor RAM's read port; at most once per table access)
    input  logic              i_deq_hold,
    // Dequeue requests to the queue manager
    output deq_req_t          o_deq_req,
    // Table access
    input  ta_req_t           i_ta_req,
    output ta_rsp_t           o_ta_rsp
);

  localparam int unsigned QPP = CFG.NQUEUES;
  localparam int unsigned QIW = (QPP > 1) ? $clog2(QPP) : 1;
  localparam int unsigned PIW = (NP > 1) ? $clog2(NP) : 1;
  localparam int unsigned TOK_W = sch_tok_w(CFG);
  localparam int unsigned RATE_W = sch_rate_w(CFG);
  localparam int unsigned BURST_W = sch_burst_w(CFG);
  // Busy window after a decision in d: d+1 .. d+SCH_BUSY. The charge is applied in
  // d+2+DEQ_LAT, seen by the queue stage in d+3+DEQ_LAT and by the port stage one cycle later.
  localparam int unsigned SCH_BUSY = DEQ_LAT + 3;
  localparam int unsigned BUSY_W = $clog2(SCH_BUSY + 1);
  // Busy counter in the cycle of the dequeue response and in the cycle the charge is applied.
  localparam int unsigned BUSY_AT_RSP = SCH_BUSY - DEQ_LAT;
  localparam int unsigned BUSY_AT_CHG = BUSY_AT_RSP - 1;

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_sch: configuration CFG fails cfg_check");
  end
  if (PED_DESC_SLOTS < 1 || PED_DESC_SLOTS > 15) begin : g_slots_error
    $error("ita_sch: PED_DESC_SLOTS must be 1 to 15 (4-bit credit field)");
  end
  if (DEQ_LAT < 1 || DEQ_LAT > 8) begin : g_lat_error
    $error("ita_sch: DEQ_LAT must be 1 to 8");
  end

  // -----------------------------------------------------------------------------------------
  // Configuration and table access
  // -----------------------------------------------------------------------------------------
  logic [NQ-1:0] q_dwrr;
  logic [NQ-1:0] q_shaper_en;
  sch_weight_t [NQ-1:0] q_weight;
  logic [NQ-1:0][RATE_W-1:0] q_rate;
  logic [NQ-1:0][BURST_W-1:0] q_burst;
  logic [NP-1:0] p_shaper_en;
  sch_qshift_t [NP-1:0] p_qshift;
  sch_ovh1_t [NP-1:0] p_ovh1;
  logic [NP-1:0][RATE_W-1:0] p_rate;
  logic [NP-1:0][BURST_W-1:0] p_burst;

  // State for table access
  logic [NQ-1:0][TOK_W-1:0] q_tokens;
  sch_def_t [NQ-1:0] q_deficit;
  logic [NQ-1:0] q_avail;
  logic [NQ-1:0] q_open;
  logic [NQ-1:0] q_pos;
  logic [NQ-1:0] q_sel;
  logic [NQ-1:0] q_owed;
  logic [NP-1:0][TOK_W-1:0] p_tokens;
  logic [NP-1:0] p_open;
  logic [NP-1:0] p_owed;
  logic [NP-1:0][QIW-1:0] p_ptr;

  // -----------------------------------------------------------------------------------------
  // Signals
  // -----------------------------------------------------------------------------------------
  deq_req_t req_r;  // the request on the output this cycle
  logic [NP-1:0][QPP-1:0] req_hit;
  logic [NP-1:0] has;
  queue_t [NP-1:0] queue;
  logic [NP-1:0] from_dwrr;
  logic [NP-1:0] cred_avail;
  logic [NP-1:0][SCH_CREDIT_W-1:0] cred_count;
  logic [NP-1:0] gnt;
  logic [PIW-1:0] gnt_idx;
  logic gnt_vld;
  logic [NP-1:0][BUSY_W-1:0] busy_r;
  logic [NP-1:0] busy;
  logic [NP-1:0] last_dwrr_r;  // the port's last decision was a DWRR choice
  logic [NP-1:0] ready;
  logic cfg_quiet;

  // Charge capture (the dequeue response) and apply registers
  logic [NP-1:0] chg_port_r;  // one-hot
  logic [NP-1:0][QPP-1:0] chg_hit_r;  // one-hot over all queues
  logic chg_dwrr_r;
  sch_neg_t chg_neg_s_r;  // -(len + overhead)
  sch_neg_t chg_neg_d_r;  // -len
  sch_neg_t rsp_len;
  sch_ovh1_t rsp_ovh1;
  logic rsp_dwrr;

  ita_sch_ta #(
      .CFG(CFG)
  ) u_ta (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ta_req     (i_ta_req),
      .o_ta_rsp     (o_ta_rsp),
      .o_q_dwrr     (q_dwrr),
      .o_q_shaper_en(q_shaper_en),
      .o_q_weight   (q_weight),
      .o_q_rate     (q_rate),
      .o_q_burst    (q_burst),
      .o_p_shaper_en(p_shaper_en),
      .o_p_qshift   (p_qshift),
      .o_p_ovh1     (p_ovh1),
      .o_p_rate     (p_rate),
      .o_p_burst    (p_burst),
      .i_q_tokens   (q_tokens),
      .i_q_deficit  (q_deficit),
      .i_q_avail    (q_avail),
      .i_q_open     (q_open),
      .i_q_pos      (q_pos),
      .i_q_sel      (q_sel),
      .i_q_owed     (q_owed),
      .i_p_tokens   (p_tokens),
      .i_p_credits  (cred_count),
      .i_p_pause    (i_pause),
      .i_p_has      (has),
      .i_p_ready    (ready),
      .i_p_busy     (busy),
      .i_p_open     (p_open),
      .i_p_owed     (p_owed),
      .i_p_ptr      (p_ptr),
      .i_p_queue    (queue),
      .i_p_from_dwrr(from_dwrr)
  );

  // -----------------------------------------------------------------------------------------
  // Charge capture: the dequeue response of the request DEQ_LAT cycles before. The shapers
  // are charged len + overhead, registered negated as ~len + (1 - overhead) = -(len +
  // overhead), one add with the per-port term 1 - overhead; the deficit is charged -len.
  // Whether the deficit is charged follows the port's last decision (a DWRR choice).
  // -----------------------------------------------------------------------------------------
  always_comb begin
    rsp_ovh1 = '0;
    rsp_dwrr = 1'b0;
    for (int unsigned p = 0; p < NP; p++) begin
      if (i_deq_rsp.port == port_t'(p)) begin
        rsp_ovh1 = p_ovh1[p];
        rsp_dwrr = last_dwrr_r[p];
      end
    end
  end

  assign rsp_len = sch_neg_t'(i_deq_rsp.pkt.len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chg_port_r <= '0;
      chg_hit_r  <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        chg_port_r[p] <= i_deq_rsp.vld && (i_deq_rsp.port == port_t'(p));
        for (int unsigned q = 0; q < QPP; q++) begin
          chg_hit_r[p][q] <= i_deq_rsp.vld && (i_deq_rsp.port == port_t'(p)) &&
              (i_deq_rsp.queue == queue_t'(q));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_deq_rsp.vld) begin
      chg_dwrr_r  <= rsp_dwrr;
      chg_neg_s_r <= ~rsp_len + sch_neg_t'(rsp_ovh1);
      chg_neg_d_r <= -rsp_len;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Queue stage per port
  // -----------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port
    always_comb begin
      for (int unsigned q = 0; q < QPP; q++) begin
        req_hit[p][q] = req_r.vld && (req_r.port == port_t'(p)) && (req_r.queue == queue_t'(q));
      end
    end

    ita_sch_qlevel #(
        .CFG(CFG)
    ) u_qlevel (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_q_pkts   (i_q_pkts[p*QPP+:QPP]),
        .i_req_hit  (req_hit[p]),
        .i_dwrr     (q_dwrr[p*QPP+:QPP]),
        .i_shaper_en(q_shaper_en[p*QPP+:QPP]),
        .i_weight   (q_weight[p*QPP+:QPP]),
        .i_rate     (q_rate[p*QPP+:QPP]),
        .i_burst    (q_burst[p*QPP+:QPP]),
        .i_qshift   (p_qshift[p]),
        .i_cfg_quiet(cfg_quiet),
        .i_chg_hit  (chg_hit_r[p]),
        .i_chg_dwrr (chg_dwrr_r),
        .i_chg_neg_s(chg_neg_s_r),
        .i_chg_neg_d(chg_neg_d_r),
        .i_gnt      (gnt[p]),
        .o_has      (has[p]),
        .o_queue    (queue[p]),
        .o_from_dwrr(from_dwrr[p]),
        .o_q_avail  (q_avail[p*QPP+:QPP]),
        .o_q_sel    (q_sel[p*QPP+:QPP]),
        .o_tokens   (q_tokens[p*QPP+:QPP]),
        .o_open     (q_open[p*QPP+:QPP]),
        .o_owed     (q_owed[p*QPP+:QPP]),
        .o_deficit  (q_deficit[p*QPP+:QPP]),
        .o_pos      (q_pos[p*QPP+:QPP]),
        .o_ptr      (p_ptr[p])
    );

    // Port shaper, charged with every frame of the port.
    ita_sch_shaper #(
        .TOK_W  (TOK_W),
        .RATE_W (RATE_W),
        .BURST_W(BURST_W),
        .MAX_CHG(CFG.MAX_FRAME_B + (1 << SCH_OVH_W) - 1)
    ) u_port_shaper (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (p_shaper_en[p]),
        .i_rate   (p_rate[p]),
        .i_burst  (p_burst[p]),
        .i_chg    (chg_port_r[p]),
        .i_chg_neg(chg_neg_s_r),
        .o_open   (p_open[p]),
        .o_tokens (p_tokens[p]),
        .o_owed   (p_owed[p])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Dequeue credits per port
  // -----------------------------------------------------------------------------------------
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
  // Busy window: a decided port waits until its charge is in its state
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      last_dwrr_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (gnt[p]) begin
          busy_r[p]      <= BUSY_W'(SCH_BUSY);
          last_dwrr_r[p] <= from_dwrr[p];
        end else if (busy_r[p] != '0) begin
          busy_r[p] <= busy_r[p] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      busy[p] = (busy_r[p] != '0);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Port stage: round robin over the ready ports
  // -----------------------------------------------------------------------------------------
  // A dequeue hold from the queue manager leaves the next request cycle empty.
  assign ready = (has & cred_avail & ~i_pause & p_open & ~busy) & {NP{~i_deq_hold}};

  ita_rr_arb #(
      .N (NP),
      .IW(PIW)
  ) u_port_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (ready),
      .i_take   (1'b1),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_gnt_vld(gnt_vld)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.vld <= 1'b0;
    end else begin
      req_r.vld <= gnt_vld;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt_vld) begin
      req_r.port  <= port_t'(gnt_idx);
      req_r.queue <= queue[gnt_idx];
    end
  end

  assign o_deq_req = req_r;

  // The scheduler reads only the frame length of the dequeued descriptor.
  logic unused_rsp;
  assign unused_rsp = ^i_deq_rsp.pkt;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // No configuration write of the scheduler in the last SCH_BUSY + 2 cycles: the exclusions
  // of the DWRR group hold only without a membership change under traffic. Simulation only.
  logic since_rst_ok;

`ifndef SYNTHESIS
  logic [BUSY_W:0] quiet_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_ta_req.vld && i_ta_req.wr &&
        ((i_ta_req.table_id == TBL_SCH_QUEUE) || (i_ta_req.table_id == TBL_SCH_PORT)))) begin
      quiet_cnt_r <= '0;
    end else if (32'(quiet_cnt_r) < SCH_BUSY + 2) begin
      quiet_cnt_r <= quiet_cnt_r + 1'b1;
    end
  end

  assign cfg_quiet = (32'(quiet_cnt_r) >= SCH_BUSY + 2);

  // At least DEQ_LAT cycles out of reset: the request history of the response check is valid.
  logic [3:0] since_rst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_rst_r <= '0;
    end else if (32'(since_rst_r) < DEQ_LAT) begin
      since_rst_r <= since_rst_r + 1'b1;
    end
  end

  assign since_rst_ok = (32'(since_rst_r) >= DEQ_LAT);
`else
  assign cfg_quiet    = 1'b1;
  assign since_rst_ok = 1'b1;
`endif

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ready != '0) |=> o_deq_req.vld)
  else $error("ita_sch: a ready port was not served");

  a_gnt_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gnt & ~(has & cred_avail & ~i_pause & p_open & ~busy)) == '0)
  else $error("ita_sch: grant to a port without data, credit, with pause, shaped or busy");

  // Every dequeue response answers the request DEQ_LAT cycles before, same port and queue.
  a_rsp_matches_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) since_rst_ok |-> (i_deq_rsp.vld == $past(
      o_deq_req.vld, DEQ_LAT
  )) && (!i_deq_rsp.vld || ((i_deq_rsp.port == $past(
      o_deq_req.port, DEQ_LAT
  )) && (i_deq_rsp.queue == $past(
      o_deq_req.queue, DEQ_LAT
  )))))
  else $error("ita_sch: dequeue response does not match the request DEQ_LAT cycles before");

  // The charge lands inside the port's busy window, one queue-stage cycle before its end.
  a_charge_in_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((chg_port_r & ~busy) == '0) &&
      (!i_deq_rsp.vld || (32'(busy_r[i_deq_rsp.port]) == BUSY_AT_RSP)))
  else $error("ita_sch: dequeue response or charge outside its port's busy window");

  for (genvar p = 0; p < NP; p++) begin : g_port_check
    a_charge_busy_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chg_port_r[p] |-> (32'(busy_r[p]) == BUSY_AT_CHG))
    else $error("ita_sch: charge of port %0d not at its place in the busy window", p);

    a_decide_not_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        gnt[p] |-> !chg_port_r[p] && !(i_deq_rsp.vld && (i_deq_rsp.port == port_t'(p))))
    else $error("ita_sch: port %0d decided while its charge is in flight", p);
  end

  // Fairness of the round robin: a ready port is decided within all_ports - 1 cycles.
  // Counters for the assertion only: simulation keeps them, synthesis has no use for them.
`ifndef SYNTHESIS
  logic [7:0] wait_sh_r[NP];

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (!i_rst_n || !ready[p] || gnt[p]) begin
        wait_sh_r[p] <= '0;
      end else begin
        wait_sh_r[p] <= wait_sh_r[p] + 8'd1;
      end
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_wait_check
    a_port_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ready[p] && !gnt[p] |-> (32'(wait_sh_r[p]) < NP - 1))
    else $error("ita_sch: ready port %0d waited %0d cycles", p, wait_sh_r[p]);
  end
`endif

endmodule : ita_sch
