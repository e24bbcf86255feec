// ita_sch_ta: configuration registers and table access of the egress scheduler.
//
// Function: holds the queue configuration (TBL_SCH_QUEUE: group, shaper on, weight, rate,
// burst) and the port configuration (TBL_SCH_PORT: shaper on, quantum shift, overhead, rate,
// burst) in flops at the configuration's widths, and answers reads of both and of the state
// snapshot TBL_SCH_STATE (tokens, deficits, flags) from the state inputs of the request cycle.
// A write sets every field of an entry; a write of weight 0, of a rate or burst bit above the
// configuration's width, of TBL_SCH_STATE or of an index out of range answers err and changes
// nothing. The port's overhead is also kept as 1 - overhead, the term the charge adds to the
// inverted frame length, written in the same cycle as the overhead itself.
// Latency: response one cycle after the request pulse; a write is in the outputs from the
// cycle after the request.
// Handshakes: i_ta_req is a one-cycle pulse; o_ta_rsp a one-cycle pulse, all zero otherwise.
module ita_sch_ta
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_sch_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE,
    localparam int unsigned NP = all_ports(CFG),
    localparam int unsigned NQ = total_queues(CFG),
    localparam int unsigned QPP = CFG.NQUEUES,
    localparam int unsigned QIW = (QPP > 1) ? $clog2(QPP) : 1,
    localparam int unsigned TOK_W = sch_tok_w(CFG),
    localparam int unsigned RATE_W = sch_rate_w(CFG),
    localparam int unsigned BURST_W = sch_burst_w(CFG)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Table access
    input  ta_req_t                                i_ta_req,
    output ta_rsp_t                                o_ta_rsp,
    // Queue configuration, per global queue id
    output logic        [NQ-1:0]                   o_q_dwrr,
    output logic        [NQ-1:0]                   o_q_shaper_en,
    output sch_weight_t [NQ-1:0]                   o_q_weight,
    output logic        [NQ-1:0][      RATE_W-1:0] o_q_rate,
    output logic        [NQ-1:0][     BURST_W-1:0] o_q_burst,
    // Port configuration, per port
    output logic        [NP-1:0]                   o_p_shaper_en,
    output sch_qshift_t [NP-1:0]                   o_p_qshift,
    output sch_ovh1_t   [NP-1:0]                   o_p_ovh1,       // 1 - overhead
    output logic        [NP-1:0][      RATE_W-1:0] o_p_rate,
    output logic        [NP-1:0][     BURST_W-1:0] o_p_burst,
    // Queue state, per global queue id
    input  logic        [NQ-1:0][       TOK_W-1:0] i_q_tokens,
    input  sch_def_t    [NQ-1:0]                   i_q_deficit,
    input  logic        [NQ-1:0]                   i_q_avail,
    input  logic        [NQ-1:0]                   i_q_open,
    input  logic        [NQ-1:0]                   i_q_pos,
    input  logic        [NQ-1:0]                   i_q_sel,
    input  logic        [NQ-1:0]                   i_q_owed,
    // Port state, per port
    input  logic        [NP-1:0][       TOK_W-1:0] i_p_tokens,
    input  logic        [NP-1:0][SCH_CREDIT_W-1:0] i_p_credits,
    input  logic        [NP-1:0]                   i_p_pause,
    input  logic        [NP-1:0]                   i_p_has,
    input  logic        [NP-1:0]                   i_p_ready,
    input  logic        [NP-1:0]                   i_p_busy,
    input  logic        [NP-1:0]                   i_p_open,
    input  logic        [NP-1:0]                   i_p_owed,
    input  logic        [NP-1:0][         QIW-1:0] i_p_ptr,
    input  queue_t      [NP-1:0]                   i_p_queue,
    input  logic        [NP-1:0]                   i_p_from_dwrr
);

  if (!cfg_check(
          CFG
      ) || (RATE_W > SCH_RATE_FIELD_W) || (BURST_W > SCH_BURST_FIELD_W) || (TOK_W > 32) ||
          (NQ > SCH_STATE_PORT_BASE) || (SCH_CREDIT_W > 4) || (QIW > 3)) begin : g_cfg_error
    $error("ita_sch_ta: configuration does not fit the table layouts");
  end

  sch_queue_cfg_t wq;  // write data as a queue entry
  sch_port_cfg_t wp;  // write data as a port entry
  logic is_q;
  logic is_p;
  logic is_s;
  logic q_hit;  // index is a queue
  logic p_hit;  // index is a port
  logic sq_hit;  // state index is a queue
  logic sp_hit;  // state index is a port
  logic rate_bad;  // a rate bit above the configuration's width
  logic burst_bad;
  logic q_wr_bad;
  logic p_wr_bad;
  logic err;
  logic [TA_DATA_W-1:0] rdata;
  ta_rsp_t rsp_nxt;
  ta_rsp_t rsp_r;

  logic [NQ-1:0] q_dwrr_r;
  logic [NQ-1:0] q_shaper_en_r;
  sch_weight_t [NQ-1:0] q_weight_r;
  logic [NQ-1:0][RATE_W-1:0] q_rate_r;
  logic [NQ-1:0][BURST_W-1:0] q_burst_r;
  logic [NP-1:0] p_shaper_en_r;
  sch_qshift_t [NP-1:0] p_qshift_r;
  sch_ovh_t [NP-1:0] p_ovh_r;
  sch_ovh1_t [NP-1:0] p_ovh1_r;
  logic [NP-1:0][RATE_W-1:0] p_rate_r;
  logic [NP-1:0][BURST_W-1:0] p_burst_r;

  assign wq = sch_queue_cfg_t'(i_ta_req.wdata);
  assign wp = sch_port_cfg_t'(i_ta_req.wdata);
  assign is_q = i_ta_req.vld && (i_ta_req.table_id == TBL_SCH_QUEUE);
  assign is_p = i_ta_req.vld && (i_ta_req.table_id == TBL_SCH_PORT);
  assign is_s = i_ta_req.vld && (i_ta_req.table_id == TBL_SCH_STATE);

  // Index decode.
  assign q_hit = (32'(i_ta_req.index) < NQ);
  assign p_hit = (32'(i_ta_req.index) < NP);
  assign sq_hit = q_hit;
  assign sp_hit = (32'(i_ta_req.index) >= SCH_STATE_PORT_BASE) &&
      (32'(i_ta_req.index) < SCH_STATE_PORT_BASE + NP);

  // Write checks: the rate and burst fields share their bit positions in both tables.
  assign rate_bad = (32'(wq.rate) >> RATE_W) != 0;
  assign burst_bad = (32'(wq.burst) >> BURST_W) != 0;
  assign q_wr_bad = rate_bad || burst_bad || (wq.weight == '0);
  assign p_wr_bad = rate_bad || burst_bad;

  always_comb begin
    if (is_q) begin
      err = !q_hit || (i_ta_req.wr && q_wr_bad);
    end else if (is_p) begin
      err = !p_hit || (i_ta_req.wr && p_wr_bad);
    end else begin
      err = i_ta_req.wr || !(sq_hit || sp_hit);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Configuration registers
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_dwrr_r      <= '0;
      q_shaper_en_r <= '0;
      q_weight_r    <= {NQ{SCH_WEIGHT_RST}};
      q_rate_r      <= '0;
      q_burst_r     <= '0;
    end else if (is_q && i_ta_req.wr && !err) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (i_ta_req.index == TA_INDEX_W'(q)) begin
          q_dwrr_r[q]      <= wq.dwrr;
          q_shaper_en_r[q] <= wq.shaper_en;
          q_weight_r[q]    <= wq.weight;
          q_rate_r[q]      <= wq.rate[RATE_W-1:0];
          q_burst_r[q]     <= wq.burst[BURST_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_shaper_en_r <= '0;
      p_qshift_r    <= {NP{SCH_QSHIFT_RST}};
      p_ovh_r       <= '0;
      p_ovh1_r      <= {NP{sch_ovh1_t'(1)}};
      p_rate_r      <= '0;
      p_burst_r     <= '0;
    end else if (is_p && i_ta_req.wr && !err) begin
      for (int unsigned p = 0; p < NP; p++) begin
        if (i_ta_req.index == TA_INDEX_W'(p)) begin
          p_shaper_en_r[p] <= wp.shaper_en;
          p_qshift_r[p]    <= wp.quantum_shift;
          p_ovh_r[p]       <= wp.overhead;
          p_ovh1_r[p]      <= sch_ovh1_t'(1) - sch_ovh1_t'(wp.overhead);
          p_rate_r[p]      <= wp.rate[RATE_W-1:0];
          p_burst_r[p]     <= wp.burst[BURST_W-1:0];
        end
      end
    end
  end

  assign o_q_dwrr      = q_dwrr_r;
  assign o_q_shaper_en = q_shaper_en_r;
  assign o_q_weight    = q_weight_r;
  assign o_q_rate      = q_rate_r;
  assign o_q_burst     = q_burst_r;
  assign o_p_shaper_en = p_shaper_en_r;
  assign o_p_qshift    = p_qshift_r;
  assign o_p_ovh1      = p_ovh1_r;
  assign o_p_rate      = p_rate_r;
  assign o_p_burst     = p_burst_r;

  // -----------------------------------------------------------------------------------------
  // Read data: configuration, or the state of the request cycle
  // -----------------------------------------------------------------------------------------
  always_comb begin
    sch_queue_cfg_t   qc;
    sch_port_cfg_t    pc;
    sch_queue_state_t qs;
    sch_port_state_t  ps;
    qc = '0;
    pc = '0;
    qs = '0;
    ps = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (i_ta_req.index == TA_INDEX_W'(q)) begin
        qc.dwrr        = q_dwrr_r[q];
        qc.shaper_en   = q_shaper_en_r[q];
        qc.weight      = q_weight_r[q];
        qc.rate        = SCH_RATE_FIELD_W'(q_rate_r[q]);
        qc.burst       = SCH_BURST_FIELD_W'(q_burst_r[q]);
        qs.tokens      = 32'(signed'(i_q_tokens[q]));
        qs.deficit     = 32'(i_q_deficit[q]);
        qs.avail       = i_q_avail[q];
        qs.shaper_open = i_q_open[q];
        qs.deficit_pos = i_q_pos[q];
        qs.selected    = i_q_sel[q];
        qs.owed        = i_q_owed[q];
      end
    end
    for (int unsigned p = 0; p < NP; p++) begin
      if (i_ta_req.index == TA_INDEX_W'(p)) begin
        pc.shaper_en     = p_shaper_en_r[p];
        pc.quantum_shift = p_qshift_r[p];
        pc.overhead      = p_ovh_r[p];
        pc.rate          = SCH_RATE_FIELD_W'(p_rate_r[p]);
        pc.burst         = SCH_BURST_FIELD_W'(p_burst_r[p]);
      end
      if (i_ta_req.index == TA_INDEX_W'(SCH_STATE_PORT_BASE + p)) begin
        ps.tokens       = 32'(signed'(i_p_tokens[p]));
        ps.credits      = 4'(i_p_credits[p]);
        ps.pause        = i_p_pause[p];
        ps.has_data     = i_p_has[p];
        ps.ready        = i_p_ready[p];
        ps.busy         = i_p_busy[p];
        ps.shaper_open  = i_p_open[p];
        ps.dwrr_ptr     = 3'(i_p_ptr[p]);
        ps.choice_queue = 3'(i_p_queue[p]);
        ps.from_dwrr    = i_p_from_dwrr[p];
        ps.owed         = i_p_owed[p];
      end
    end
    if (is_q) begin
      rdata = qc;
    end else if (is_p) begin
      rdata = pc;
    end else if (sp_hit) begin
      rdata = ps;
    end else begin
      rdata = qs;
    end
  end

  always_comb begin
    rsp_nxt = '0;
    if (is_q || is_p || is_s) begin
      rsp_nxt.vld   = 1'b1;
      rsp_nxt.tag   = i_ta_req.tag;
      rsp_nxt.err   = err;
      rsp_nxt.rdata = (err || i_ta_req.wr) ? '0 : rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r <= '0;
    end else begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_ta_rsp = rsp_r;

  // No table here clears on read; reserved bits of the write data are ignored.
  logic unused_bits;
  assign unused_bits = ^{
    i_ta_req.clr,
    wq.rsvd0,
    wq.rsvd1,
    wq.rsvd2,
    wq.rsvd3,
    wp.rsvd0,
    wp.rsvd1,
    wp.rsvd2,
    wp.rsvd3,
    wp.rsvd4
  };

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  a_ta_rsp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_rsp.vld |=> !o_ta_rsp.vld)
  else $error("ita_sch_ta: table-access response longer than one cycle");

  a_ta_rsp_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ta_rsp.vld |-> $past(
      is_q || is_p || is_s
  ) && (o_ta_rsp.tag == $past(
      i_ta_req.tag
  )))
  else $error("ita_sch_ta: response without a request of this unit, or with another tag");

  for (genvar q = 0; q < NQ; q++) begin : g_weight_check
    a_weight_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) q_weight_r[q] != '0)
    else $error("ita_sch_ta: weight of queue %0d is 0", q);
  end

endmodule : ita_sch_ta
