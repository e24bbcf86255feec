// ita_sch_qlevel: queue stage of one port of the egress scheduler.
//
// Function: per queue, available (the queue manager's occupancy, corrected for the dequeue
// request in flight) and shaper open (ita_sch_shaper) give the eligible queues; the
// strict-priority group (ita_sch_sp_group, highest index) and the DWRR group (ita_sch_dwrr)
// choose among their members, the strict-priority group's choice first; the choice is
// registered for the port stage. The charge of a dequeued frame of this port (after the
// decision) updates the queue's shaper and, for a DWRR choice, its deficit.
// Latency: one cycle: i_q_pkts, i_req_hit and the registered shaper and deficit state in cycle
// t give o_has / o_queue / o_from_dwrr in t+1; a charge in t is in the state from t+1.
// Handshakes: none (levels in, registered levels out).
// Hazard: the port's own decision in cycle t is neither in the choice of t+1 nor charged
// before t+4; the port stage keeps the port busy until the charge is in the state.
module ita_sch_qlevel
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NQ = CFG.NQUEUES,
    localparam int unsigned QIW = (NQ > 1) ? $clog2(NQ) : 1,
    localparam int unsigned TOK_W = sch_tok_w(CFG),
    localparam int unsigned RATE_W = sch_rate_w(CFG),
    localparam int unsigned BURST_W = sch_burst_w(CFG)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Occupancy of the port's queues (queue manager), packets not yet dequeue-requested
    input  q_pkts_t     [ NQ-1:0]              i_q_pkts,
    // The dequeue request on the output this cycle, one-hot over the port's queues
    input  logic        [ NQ-1:0]              i_req_hit,
    // Configuration of the port's queues and the port's quantum unit
    input  logic        [ NQ-1:0]              i_dwrr,
    input  logic        [ NQ-1:0]              i_shaper_en,
    input  sch_weight_t [ NQ-1:0]              i_weight,
    input  logic        [ NQ-1:0][ RATE_W-1:0] i_rate,
    input  logic        [ NQ-1:0][BURST_W-1:0] i_burst,
    input  sch_qshift_t                        i_qshift,
    input  logic                               i_cfg_quiet,  // for the assertions
    // Charge of a dequeued frame of this port
    input  logic        [ NQ-1:0]              i_chg_hit,    // one-hot or zero
    input  logic                               i_chg_dwrr,   // the decision was a DWRR choice
    input  sch_neg_t                           i_chg_neg_s,  // -(len + overhead), shapers
    input  sch_neg_t                           i_chg_neg_d,  // -len, deficit
    // The port stage decided this port in this cycle (with the registered choice)
    input  logic                               i_gnt,
    // Registered choice for the port stage
    output logic                               o_has,        // a queue is chosen
    output queue_t                             o_queue,      // the queue to dequeue from
    output logic                               o_from_dwrr,  // the choice is the DWRR group's
    // State for table access
    output logic        [ NQ-1:0]              o_q_avail,    // availability this cycle (state read)
    output logic        [ NQ-1:0]              o_q_sel,      // per queue: is the choice
    output logic        [ NQ-1:0][  TOK_W-1:0] o_tokens,
    output logic        [ NQ-1:0]              o_open,
    output logic        [ NQ-1:0]              o_owed,
    output sch_def_t    [ NQ-1:0]              o_deficit,
    output logic        [ NQ-1:0]              o_pos,
    output logic        [QIW-1:0]              o_ptr
);

  if (!cfg_check(CFG) || (QIW > QUEUE_W)) begin : g_cfg_error
    $error("ita_sch_qlevel: configuration CFG fails cfg_check");
  end

  logic   [ NQ-1:0] nonzero;  // holds a packet not yet requested, as the queue manager counts
  logic   [ NQ-1:0] avail;  // holds a packet after the request in flight
  logic   [ NQ-1:0] open;  // shaper off or tokens >= 0
  logic   [ NQ-1:0] elig;  // available and open
  logic             sp_vld;
  logic   [QIW-1:0] sp_idx;
  logic   [ NQ-1:0] sp_sel;
  logic             dw_vld;
  logic   [QIW-1:0] dw_idx;
  logic   [ NQ-1:0] dw_sel;
  logic             dw_take;
  logic             has_r;
  queue_t           queue_r;
  logic             from_dwrr_r;
  logic   [ NQ-1:0] sel_r;

  // The request on the output this cycle is counted by the queue manager only from the next
  // cycle on: a queue with one packet and that request has nothing left to request.
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      nonzero[q] = (i_q_pkts[q] != '0);
      avail[q]   = nonzero[q] && !(i_req_hit[q] && (i_q_pkts[q] == q_pkts_t'(1)));
    end
  end

  // Queue shapers, charged with the port's overhead included.
  for (genvar q = 0; q < NQ; q++) begin : g_shaper
    ita_sch_shaper #(
        .TOK_W  (TOK_W),
        .RATE_W (RATE_W),
        .BURST_W(BURST_W),
        .MAX_CHG(CFG.MAX_FRAME_B + (1 << SCH_OVH_W) - 1)
    ) u_shaper (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (i_shaper_en[q]),
        .i_rate   (i_rate[q]),
        .i_burst  (i_burst[q]),
        .i_chg    (i_chg_hit[q]),
        .i_chg_neg(i_chg_neg_s),
        .o_open   (open[q]),
        .o_tokens (o_tokens[q]),
        .o_owed   (o_owed[q])
    );
  end

  assign elig = avail & open;

  ita_sch_sp_group #(
      .N(NQ)
  ) u_sp (
      .i_elig(elig & ~i_dwrr),
      .o_vld (sp_vld),
      .o_idx (sp_idx),
      .o_sel (sp_sel)
  );

  // The pointer follows a decision of this port made with a DWRR choice.
  assign dw_take = i_gnt && has_r && from_dwrr_r;

  ita_sch_dwrr #(
      .N        (NQ),
      .MAX_FRAME(CFG.MAX_FRAME_B)
  ) u_dwrr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_member   (i_dwrr),
      .i_weight   (i_weight),
      .i_qshift   (i_qshift),
      .i_elig     (elig),
      .i_chg_hit  (i_chg_dwrr ? i_chg_hit : '0),
      .i_chg_neg  (i_chg_neg_d),
      .i_take     (dw_take),
      .i_take_idx (QIW'(queue_r)),
      .i_cfg_quiet(i_cfg_quiet),
      .o_vld      (dw_vld),
      .o_idx      (dw_idx),
      .o_sel      (dw_sel),
      .o_deficit  (o_deficit),
      .o_pos      (o_pos),
      .o_ptr      (o_ptr)
  );

  // Strict-priority group above the DWRR group.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_r       <= 1'b0;
      queue_r     <= '0;
      from_dwrr_r <= 1'b0;
      sel_r       <= '0;
    end else begin
      has_r       <= sp_vld || dw_vld;
      queue_r     <= sp_vld ? queue_t'(sp_idx) : queue_t'(dw_idx);
      from_dwrr_r <= !sp_vld && dw_vld;
      sel_r       <= sp_vld ? sp_sel : dw_sel;
    end
  end

  assign o_has       = has_r;
  assign o_queue     = queue_r;
  assign o_from_dwrr = from_dwrr_r;
  assign o_q_avail   = avail;
  assign o_q_sel     = sel_r;
  assign o_open      = open;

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

  a_sel_in_elig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((sp_sel | dw_sel) & ~elig) == '0)
  else $error("ita_sch_qlevel: selected queue not eligible");

  a_has_matches_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) has_r == (sel_r != '0))
  else $error("ita_sch_qlevel: choice valid without a selected queue");

  a_charge_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_chg_hit))
  else $error("ita_sch_qlevel: charge hits more than one queue");

endmodule : ita_sch_qlevel
