// ita_obs: counter engine of the observability unit.
//
// Function: seven counter banks (ita_obs_cnt_bank), one per event source of the event bus:
// port rx and tx (index port, CPU port included), queue enqueue, dequeue and drop (index
// global queue id), drop reason from ING and from the pipeline (index reason; the table
// entry is the sum of both). Every bank counts one event per cycle with 64-bit packet and
// byte counters. The tables TBL_OBS_PORT_CNT, TBL_OBS_Q_CNT and TBL_OBS_DROP_CNT are read,
// and read and cleared (ta_req_t.clr), through the table-access bus; layouts in ita_obs_pkg.
// Table access: a request for an owned table is checked (index in range, not a write: else
// a response with err in the cycle after the request), then handed to its bank (both drop
// banks for the drop table), which serves it in a slot without an event or claims one after
// CLAIM_WAIT cycles, deferring that cycle's event; both drop banks issue it in one cycle, so
// their counts are read together. The bank values are summed (32-bit halves, carry
// registered) and answered with one o_ta_rsp pulse carrying the request's tag. A new
// request replaces one in progress; a bank result of the old one is then ignored.
// Latency: the response 8 cycles after the request pulse when the bank has no events; at
// most 24 + (deferred events of its banks at the claim) under any event load.
// Init: after reset every entry of every bank is written zero (one entry per cycle, all
// banks together), then o_init_done rises; accesses wait for it.
module ita_obs
  import ita_cfg_pkg::*;
  import ita_pkg::*;
  import ita_obs_pkg::*;
#(
    parameter cfg_t CFG = CFG_EDGE
) (
    input  logic     i_clk,
    input  logic     i_rst_n,
    // Event bus from the units
    input  evt_bus_t i_evt,
    // Table-access bus; the counter tables are read only, so the write data is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ta_req_t  i_ta_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output ta_rsp_t  o_ta_rsp,
    // Init sweep finished
    output logic     o_init_done
);

  localparam int unsigned NPORTS_ALL = all_ports(CFG);
  localparam int unsigned NQ = total_queues(CFG);
  localparam int unsigned SWEEP_D = sweep_depth(CFG);
  localparam int unsigned HW = CNT_HALF_W;
  localparam int unsigned WAIT_W = $clog2(CLAIM_WAIT + 1);
  localparam int unsigned IDX_W = idx_w(SWEEP_D);  // entry index of the deepest bank

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("ita_obs: configuration CFG fails cfg_check");
  end
  if (SWEEP_D > (1 << CNT_IDX_W) || NPORTS_ALL > (1 << PCNT_PORT_W) || NQ > (1 << QCNT_QID_W)) begin
    : g_param_error
    $error("ita_obs: counter index layouts too narrow for the configuration");
  end

  // -----------------------------------------------------------------------------------------
  // Init sweep
  // -----------------------------------------------------------------------------------------
  logic                 sweep_r;
  logic [CNT_IDX_W-1:0] sweep_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + CNT_IDX_W'(1);
      if (32'(sweep_addr_r) == SWEEP_D - 1) sweep_r <= 1'b0;
    end
  end

  assign o_init_done = !sweep_r;

  // -----------------------------------------------------------------------------------------
  // Request decode
  // -----------------------------------------------------------------------------------------
  logic                 own;  // request for a table of this unit
  logic                 idx_ok;  // index within the table's layout and range
  logic [NUM_BANKS-1:0] req_banks;  // banks that serve the request
  logic [    IDX_W-1:0] req_idx;  // entry within the banks

  always_comb begin : p_decode
    logic [PCNT_PORT_W-1:0] port;
    logic [ QCNT_QID_W-1:0] qid;
    logic [QCNT_KIND_W-1:0] kind;
    own       = 1'b0;
    idx_ok    = 1'b0;
    req_banks = '0;
    req_idx   = '0;
    port      = i_ta_req.index[PCNT_PORT_LSB+:PCNT_PORT_W];
    qid       = i_ta_req.index[QCNT_QID_LSB+:QCNT_QID_W];
    kind      = i_ta_req.index[QCNT_KIND_LSB+:QCNT_KIND_W];
    case (i_ta_req.table_id)
      TBL_OBS_PORT_CNT: begin
        own     = 1'b1;
        idx_ok  = (i_ta_req.index[TA_INDEX_W-1:PCNT_IDX_W] == '0) && (32'(port) < NPORTS_ALL);
        req_idx = IDX_W'(port);
        if (i_ta_req.index[PCNT_DIR_BIT] == PCNT_TX[0]) req_banks[BANK_TX] = 1'b1;
        else req_banks[BANK_RX] = 1'b1;
      end
      TBL_OBS_Q_CNT: begin
        own = 1'b1;
        idx_ok  = (i_ta_req.index[TA_INDEX_W-1:QCNT_IDX_W] == '0) && (32'(qid) < NQ) &&
            (kind <= QCNT_KIND_W'(QCNT_DROP));
        req_idx = IDX_W'(qid);
        case (kind)
          QCNT_KIND_W'(QCNT_ENQ): req_banks[BANK_ENQ] = 1'b1;
          QCNT_KIND_W'(QCNT_DEQ): req_banks[BANK_DEQ] = 1'b1;
          default:                req_banks[BANK_QDROP] = 1'b1;
        endcase
      end
      TBL_OBS_DROP_CNT: begin
        own                       = 1'b1;
        idx_ok                    = (i_ta_req.index[TA_INDEX_W-1:DCNT_IDX_W] == '0);
        req_idx                   = IDX_W'(i_ta_req.index[DCNT_IDX_W-1:0]);
        req_banks[BANK_DROP_ING]  = 1'b1;
        req_banks[BANK_DROP_CORE] = 1'b1;
      end
      default: ;
    endcase
  end

  logic take_req;  // a valid read of an owned table: start it
  logic bad_req;  // an owned table, but a write or an index out of range: err

  assign take_req = i_ta_req.vld && own && idx_ok && !i_ta_req.wr;
  assign bad_req  = i_ta_req.vld && own && !(idx_ok && !i_ta_req.wr);

  // -----------------------------------------------------------------------------------------
  // Access in progress
  // -----------------------------------------------------------------------------------------
  logic act_r;  // an access is in progress
  logic [NUM_BANKS-1:0] need_r;  // banks that serve it
  logic [NUM_BANKS-1:0] pend_r;  // banks that have not issued it yet
  logic [NUM_BANKS-1:0] got_r;  // banks that have returned their value
  logic [IDX_W-1:0] idx_r;
  logic clr_r;
  logic [TA_TAG_W-1:0] tag_r;
  logic [WAIT_W-1:0] wait_r;  // cycles waited for a slot, saturating at CLAIM_WAIT
  logic claim;
  logic all_got;  // every bank has returned: sum and answer

  logic [NUM_BANKS-1:0] bank_ready;
  logic [NUM_BANKS-1:0] bank_go;  // issue in every bank of the access in the same cycle
  logic [NUM_BANKS-1:0] bank_done;
  logic [TA_TAG_W-1:0] bank_tag[NUM_BANKS];
  obs_cnt_t bank_data[NUM_BANKS];
  logic [NUM_BANKS-1:0] bank_hit;  // a result of the access in progress

  assign claim   = (32'(wait_r) >= CLAIM_WAIT);
  assign bank_go = ((pend_r & ~bank_ready) == '0) ? pend_r : '0;
  assign all_got = act_r && (got_r == need_r);

  always_comb begin : p_hit
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_hit[b] = act_r && need_r[b] && !got_r[b] && bank_done[b] && (bank_tag[b] == tag_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r  <= 1'b0;
      need_r <= '0;
      pend_r <= '0;
      got_r  <= '0;
      wait_r <= '0;
    end else begin
      if (take_req) begin
        // A new request replaces the one in progress.
        act_r  <= 1'b1;
        need_r <= req_banks;
        pend_r <= req_banks;
        got_r  <= '0;
        wait_r <= '0;
      end else if (bad_req || all_got) begin
        act_r  <= 1'b0;
        need_r <= '0;
        pend_r <= '0;
        got_r  <= '0;
      end else begin
        pend_r <= pend_r & ~bank_go;
        got_r  <= got_r | bank_hit;
        if (!claim && !sweep_r && (pend_r != '0)) wait_r <= wait_r + WAIT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_req) begin
      idx_r <= req_idx;
      clr_r <= i_ta_req.clr;
      tag_r <= i_ta_req.tag;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Banks
  // -----------------------------------------------------------------------------------------
  cnt_evt_t bank_evt[NUM_BANKS];

  always_comb begin : p_evt
    bank_evt[BANK_RX]        = i_evt.rx;
    bank_evt[BANK_TX]        = i_evt.tx;
    bank_evt[BANK_ENQ]       = i_evt.enq;
    bank_evt[BANK_DEQ]       = i_evt.deq;
    bank_evt[BANK_QDROP]     = i_evt.qdrop;
    bank_evt[BANK_DROP_ING]  = i_evt.drop_ing;
    bank_evt[BANK_DROP_CORE] = i_evt.drop_core;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned D = bank_depth(CFG, b);
    localparam int unsigned AW = idx_w(D);

    ita_obs_cnt_bank #(
        .CFG  (CFG),
        .DEPTH(D)
    ) u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_sweep     (sweep_r),
        .i_sweep_addr(sweep_addr_r),
        .i_evt       (bank_evt[b]),
        .i_acc_pend  (pend_r[b]),
        .i_acc_claim (claim),
        .i_acc_idx   (AW'(idx_r)),
        .i_acc_clr   (clr_r),
        .i_acc_tag   (tag_r),
        .o_acc_ready (bank_ready[b]),
        .i_acc_go    (bank_go[b]),
        .o_acc_done  (bank_done[b]),
        .o_acc_tag   (bank_tag[b]),
        .o_acc_data  (bank_data[b])
    );
  end

  // -----------------------------------------------------------------------------------------
  // Results: the ingress drop bank or the single bank into operand A, the pipeline drop bank
  // into operand B (zero for the single-bank tables), then a 64-bit sum in two stages.
  // -----------------------------------------------------------------------------------------
  obs_cnt_t res_a_r;
  obs_cnt_t res_b_r;
  obs_cnt_t res_a_nxt;
  logic     res_a_we;  // a bank other than the pipeline drop bank returns its value

  always_comb begin : p_res_a
    res_a_we  = 1'b0;
    res_a_nxt = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if ((b != BANK_DROP_CORE) && bank_hit[b]) begin
        res_a_we  = 1'b1;
        res_a_nxt = bank_data[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_a_we) begin
      res_a_r <= res_a_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_req) begin
      res_b_r <= '0;
    end else if (bank_hit[BANK_DROP_CORE]) begin
      res_b_r <= bank_data[BANK_DROP_CORE];
    end
  end

  // Sum stage 1: low halves
  logic                sum1_vld_r;
  logic [TA_TAG_W-1:0] sum1_tag_r;
  logic [        HW:0] sum1_lo_p_r;
  logic [        HW:0] sum1_lo_b_r;
  logic [      HW-1:0] sum1_hi_ap_r;
  logic [      HW-1:0] sum1_hi_bp_r;
  logic [      HW-1:0] sum1_hi_ab_r;
  logic [      HW-1:0] sum1_hi_bb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum1_vld_r <= 1'b0;
    end else begin
      sum1_vld_r <= all_got && !take_req && !bad_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (all_got) begin
      sum1_tag_r   <= tag_r;
      sum1_lo_p_r  <= {1'b0, res_a_r.pkts[HW-1:0]} + {1'b0, res_b_r.pkts[HW-1:0]};
      sum1_lo_b_r  <= {1'b0, res_a_r.bytes[HW-1:0]} + {1'b0, res_b_r.bytes[HW-1:0]};
      sum1_hi_ap_r <= res_a_r.pkts[CNT_W-1:HW];
      sum1_hi_bp_r <= res_b_r.pkts[CNT_W-1:HW];
      sum1_hi_ab_r <= res_a_r.bytes[CNT_W-1:HW];
      sum1_hi_bb_r <= res_b_r.bytes[CNT_W-1:HW];
    end
  end

  // Sum stage 2: high halves with the carry, into the response register
  obs_cnt_t sum2;
  ta_rsp_t  rsp_r;
  ta_rsp_t  rsp_nxt;

  always_comb begin : p_sum2
    sum2.pkts  = {sum1_hi_ap_r + sum1_hi_bp_r + HW'(sum1_lo_p_r[HW]), sum1_lo_p_r[HW-1:0]};
    sum2.bytes = {sum1_hi_ab_r + sum1_hi_bb_r + HW'(sum1_lo_b_r[HW]), sum1_lo_b_r[HW-1:0]};
  end

  // An err answer goes out the cycle after its request, straight from the request decode (a
  // table id compare and small index compares, then this multiplexer); a sum finishing in
  // the same cycle belongs to a request that the erroneous one replaced, and is dropped.
  always_comb begin : p_rsp
    rsp_nxt = '0;
    if (bad_req) begin
      rsp_nxt.vld = 1'b1;
      rsp_nxt.tag = i_ta_req.tag;
      rsp_nxt.err = 1'b1;
    end else if (sum1_vld_r) begin
      rsp_nxt.vld   = 1'b1;
      rsp_nxt.tag   = sum1_tag_r;
      rsp_nxt.rdata = sum2;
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

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  a_pend_in_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_r & ~need_r) == '0)
  else $error("ita_obs: bank pending outside the access");
  a_got_in_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (got_r & ~need_r) == '0)
  else $error("ita_obs: bank result outside the access");
  a_got_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (got_r & pend_r) == '0)
  else $error("ita_obs: bank result before the bank took the access");
  a_need_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r |-> ($onehot(
      need_r
  ) || (need_r == ((NUM_BANKS)'(1) << BANK_DROP_ING | (NUM_BANKS)'(1) << BANK_DROP_CORE))))
  else $error("ita_obs: access served by an unexpected set of banks");
  // Both drop banks of a drop-table access issue it in the same cycle.
  a_drop_pair_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[BANK_DROP_ING] && pend_r[BANK_DROP_CORE] |->
      (bank_go[BANK_DROP_ING] == bank_go[BANK_DROP_CORE]))
  else $error("ita_obs: drop banks issued an access in different cycles");
  a_rsp_zero_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ta_rsp.vld |-> (o_ta_rsp == '0))
  else $error("ita_obs: response bus not zero outside a response");
  a_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ta_req.vld |=> !i_ta_req.vld)
  else $error("ita_obs: table-access request longer than one cycle");

endmodule : ita_obs
