// ita_sch_qlevel: queue stage of one port of the egress scheduler.
//
// Function: from the queue manager's occupancy of the port's queues, corrected for the
// dequeue request in flight (issued last cycle, not yet counted by the queue manager), finds
// the queues that hold a packet not yet requested and selects one through the scheduling
// groups. This release has the strict-priority group only, with every queue a member; the
// queue shapers and the DWRR group (below the strict-priority group) are not in this release
// and belong in this stage, between the eligibility vector and the registered choice.
// Latency: one cycle: i_q_pkts and i_req_hit in cycle t give o_has / o_queue in t+1.
// Handshakes: none (levels in, registered levels out).
// Hazard: the port's own request decided in cycle t is not in o_queue of t+1; the port stage
// therefore never decides for the same port in two consecutive cycles.
module ita_sch_qlevel
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NQ = CFG.NQUEUES
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Occupancy of the port's queues (queue manager), packets not yet dequeue-requested
    input  q_pkts_t [NQ-1:0] i_q_pkts,
    // The dequeue request on the output this cycle, one-hot over the port's queues
    input  logic    [NQ-1:0] i_req_hit,
    // Registered choice for the port stage
    output logic             o_has,      // some queue holds a packet not yet requested
    output queue_t           o_queue,    // the queue to dequeue from
    // Registered status for table access
    output logic    [NQ-1:0] o_q_avail,  // per queue: holds a packet not yet requested
    output logic    [NQ-1:0] o_q_sel     // per queue: is the current choice
);

  localparam int unsigned QIW = (NQ > 1) ? $clog2(NQ) : 1;

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_sch_qlevel: configuration CFG fails cfg_check");
  end

  logic   [ NQ-1:0] nonzero;  // holds a packet not yet requested, as the queue manager counts
  logic   [ NQ-1:0] avail;  // holds a packet after the request in flight
  logic   [ NQ-1:0] sp_member;  // strict-priority group membership
  logic             sp_vld;
  logic   [QIW-1:0] sp_idx;
  logic   [ NQ-1:0] sp_sel;
  logic             has_r;
  queue_t           queue_r;
  logic   [ NQ-1:0] avail_r;
  logic   [ NQ-1:0] sel_r;

  // The request on the output this cycle is counted by the queue manager only from the next
  // cycle on: a queue with one packet and that request has nothing left to request.
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      nonzero[q] = (i_q_pkts[q] != '0);
      avail[q]   = nonzero[q] && !(i_req_hit[q] && (i_q_pkts[q] == q_pkts_t'(1)));
    end
  end

  // Every queue is in the strict-priority group in this release.
  assign sp_member = '1;

  ita_sch_sp_group #(
      .N(NQ)
  ) u_sp (
      .i_elig(avail & sp_member),
      .o_vld (sp_vld),
      .o_idx (sp_idx),
      .o_sel (sp_sel)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_r   <= 1'b0;
      queue_r <= '0;
      avail_r <= '0;
      sel_r   <= '0;
    end else begin
      has_r   <= sp_vld;
      queue_r <= queue_t'(sp_idx);
      avail_r <= avail;
      sel_r   <= sp_sel;
    end
  end

  assign o_has     = has_r;
  assign o_queue   = queue_r;
  assign o_q_avail = avail_r;
  assign o_q_sel   = sel_r;

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_req_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_req_hit))
  else $error("ita_sch_qlevel: request hits more than one queue");

  // A request is only ever issued for a queue that holds a packet not yet requested.
  a_req_hit_has_pkt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_hit & ~nonzero) == '0)
  else $error("ita_sch_qlevel: request for an empty queue");

  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sp_sel))
  else $error("ita_sch_qlevel: strict-priority select not one-hot");

  a_sel_in_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sp_sel & ~avail) == '0)
  else $error("ita_sch_qlevel: selected queue holds no packet");

  a_has_matches_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) has_r == (sel_r != '0))
  else $error("ita_sch_qlevel: choice valid without a selected queue");

endmodule : ita_sch_qlevel
