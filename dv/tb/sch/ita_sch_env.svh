// ita_sch_env: drives ita_sch and checks it against the chapter model (ita_sch_model), the
// queue-manager model (ita_sch_qm) and the dispatcher model (ita_sch_disp).
//
// Each cycle c, at the falling edge: the outputs of c are sampled; the model steps cycle c-1
// with the decision the unit made in c-1 (the request on the output in c) and the checks of
// that decision run; the table-access response of c is compared with what the model expected
// of the request of c-1; then the inputs of c are driven (table-access request, the test's
// hook, the queue manager's occupancy and response, the dispatcher's credit returns, pause).
class ita_sch_env;
  virtual ita_tb_sch_if vif;
  ita_sch_model model;
  ita_sch_qm qm;
  ita_sch_disp disp;
  ita_sch_test_base test;
  longint n;  // cycle count of the bench (the cycle being driven)
  int unsigned errors;
  int unsigned max_print;
  // Traffic: backlog target per queue, random arrivals (per 10,000 cycles), length kind
  int fill[TQ];
  int load[TQ];
  int len_kind[TQ];
  int len_fix[TQ];
  int gen_ptr;
  bit pause_lvl[NP];
  int hold_rate;  // dequeue-hold pulses per 10,000 cycles
  bit hold_now;
  bit s_hold;
  longint n_starved;
  longint n_hold;
  longint n_hold_block;  // port cycles held only by the dequeue hold
  bit rst_req;
  // Saved inputs of the previous cycle, for the model step
  int s_qp[TQ];
  deq_req_t s_req;
  deq_rsp_t s_rsp;
  bit s_cret[NP];
  bit s_pause[NP];
  bit s_rst;
  bit s_valid;
  ita_sch_ta_op s_ta;
  ita_sch_ta_op ta_q[$];
  logic [15:0] ta_tag;
  bit ta_busy;
  // Decisions waiting for their responses: measurement window flag
  bit dec_win[$];
  bit meas_on;
  // Figures and counters
  longint n_dec;
  longint n_dec_dwrr;
  longint n_ta;
  longint n_cyc;
  longint n_skipped;  // cycles with a ready port and no decision
  longint n_ready_cyc;
  int wait_cnt[NP];
  int max_wait;
  // cycles with a port that has data and credit but is paused
  longint n_paused_ready;
  longint n_dec_pause_edge;  // decisions in the cycle before a port's pause rises
  longint n_credit_block;  // cycles with data, no credit
  longint n_qshaper_block;  // cycles with an available queue behind a closed shaper
  longint n_pshaper_block;
  // decisions of the SP group while the DWRR group had an eligible queue
  longint n_sp_over_dwrr;
  longint tot_bytes[TQ];
  longint tot_frames[TQ];
  longint win_bytes[TQ];
  longint win_chg[TQ];
  longint win_pchg[NP];
  longint win_frames[TQ];
  longint dec_cyc_q[TQ][$];  // decision cycles per queue (tests that look)
  bit record_dec;

  function new(virtual ita_tb_sch_if vif);
    this.vif = vif;
    model = new();
    qm = new();
    disp = new();
    errors = 0;
    max_print = 40;
    n = 0;
    ta_tag = 16'h1;
    gen_ptr = 0;
    hold_rate = 0;
    s_hold = 1'b0;
    hold_now = 1'b0;
    rst_req = 1'b1;
    s_valid = 1'b0;
    meas_on = 1'b0;
    record_dec = 1'b0;
    max_wait = 0;
    for (int g = 0; g < TQ; g++) begin
      fill[g] = 0;
      load[g] = 0;
      len_kind[g] = 0;
      len_fix[g] = 64;
      tot_bytes[g] = 0;
      tot_frames[g] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      pause_lvl[p] = 1'b0;
      wait_cnt[p]  = 0;
    end
    clear_window();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR: cycle %0d: %s", n, msg);
  endfunction

  function void clear_window();
    for (int g = 0; g < TQ; g++) begin
      win_bytes[g] = 0;
      win_chg[g] = 0;
      win_frames[g] = 0;
    end
    for (int p = 0; p < NP; p++) win_pchg[p] = 0;
  endfunction

  function int rand_len(int g);
    int r;
    case (len_kind[g])
      1: return $urandom_range(60, 128);
      2: return len_fix[g];
      3: return $urandom_range(60, MAX_LEN);
      4: return $urandom_range(60, 1518);
      default: begin
        r = $urandom_range(0, 99);
        if (r < 15) return $urandom_range(60, 128);
        if (r < 85) return $urandom_range(60, 1518);
        if (r < 95) return $urandom_range(1000, 1518);
        return $urandom_range(1519, MAX_LEN);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------------------
  function void ta_issue(ita_sch_ta_op op);
    ta_q.push_back(op);
  endfunction

  function void ta_push(table_id_e tbl, int unsigned index, bit wr, logic [127:0] d);
    ita_sch_ta_op op;
    op = new(tbl, index, wr, d);
    ta_q.push_back(op);
  endfunction

  task ta_wait(ita_sch_ta_op op);
    int k;
    k = 0;
    while (!op.done && k < 1000) begin
      tick();
      k++;
    end
    if (!op.done)
      error($sformatf("table access %s index 0x%0h: no response", op.tbl.name(), op.index));
  endtask

  task ta_write(table_id_e tbl, int unsigned index, logic [127:0] d, bit exp_err = 1'b0);
    ita_sch_ta_op op;
    op = new(tbl, index, 1'b1, d);
    ta_issue(op);
    ta_wait(op);
    if (op.done && op.got_err != exp_err)
      error($sformatf(
            "write %s 0x%0h: err %0b, chapter: %0b", tbl.name(), index, op.got_err, exp_err));
  endtask

  task ta_read(table_id_e tbl, int unsigned index, output logic [127:0] d);
    ita_sch_ta_op op;
    op = new(tbl, index, 1'b0, '0);
    ta_issue(op);
    ta_wait(op);
    d = op.got_data;
  endtask

  // Expectation of a request issued in the cycle the model has just evaluated (Tables).
  function void ta_expect(ita_sch_ta_op op);
    int unsigned ix;
    ix = op.index;
    op.exp_err = 1'b0;
    op.exp_mask = '1;
    case (op.tbl)
      TBL_SCH_QUEUE: begin
        if (ix >= TQ) op.exp_err = 1'b1;
        else if (op.wr) op.exp_err = write_bad(op.wdata, 1'b1);
        else op.exp_data = model.read_queue(ix);
      end
      TBL_SCH_PORT: begin
        if (ix >= NP) op.exp_err = 1'b1;
        else if (op.wr) op.exp_err = write_bad(op.wdata, 1'b0);
        else op.exp_data = model.read_port(ix);
      end
      TBL_SCH_STATE: begin
        if (op.wr) op.exp_err = 1'b1;
        else if (ix < TQ) model.read_qstate(ix, op.exp_data, op.exp_mask);
        else if (ix >= SPEC_STATE_PORT && ix < SPEC_STATE_PORT + NP)
          model.read_pstate(ix - SPEC_STATE_PORT, op.exp_data, op.exp_mask);
        else op.exp_err = 1'b1;
      end
      default: op.exp_none = 1'b1;
    endcase
  endfunction

  // A write with weight 0 (queue table) or a rate or burst bit above the configuration's
  // width answers err (Tables).
  function bit write_bad(logic [127:0] d, bit is_queue);
    if (is_queue && d[15:8] == 8'd0) return 1'b1;
    if ((d[51:32] >> SPEC_RATE_W) != 0) return 1'b1;
    if ((d[83:64] >> SPEC_BURST_W) != 0) return 1'b1;
    return 1'b0;
  endfunction

  function void ta_apply_write(ita_sch_ta_op op);
    if (!op.wr || op.exp_err || op.exp_none) return;
    if (op.tbl == TBL_SCH_QUEUE) model.write_queue(op.index, op.wdata);
    if (op.tbl == TBL_SCH_PORT) model.write_port(op.index, op.wdata);
  endfunction

  function void ta_check(ta_rsp_t rsp);
    if (s_ta == null || s_ta.exp_none || s_rst) begin
      if (rsp != '0)
        error($sformatf(
              "table-access response not the cycle after a request %s",
              s_ta == null ? "" : "of this unit"
              ));
      if (s_ta != null) s_ta.done = 1'b1;
      return;
    end
    n_ta++;
    s_ta.done = 1'b1;
    s_ta.got_err = rsp.err;
    s_ta.got_data = rsp.rdata;
    if (!rsp.vld) begin
      error($sformatf(
            "%s 0x%0h: no response the cycle after the request", s_ta.tbl.name(), s_ta.index));
      return;
    end
    if (rsp.tag != s_ta.tag)
      error($sformatf("response tag 0x%0h, request 0x%0h", rsp.tag, s_ta.tag));
    if (rsp.err != s_ta.exp_err)
      error($sformatf(
            "%s %s 0x%0h data 0x%032h: err %0b, chapter %0b",
            s_ta.wr ? "write" : "read",
            s_ta.tbl.name(),
            s_ta.index,
            s_ta.wdata,
            rsp.err,
            s_ta.exp_err
            ));
    else if (!s_ta.wr && !s_ta.exp_err && ((rsp.rdata ^ s_ta.exp_data) & s_ta.exp_mask) != 0)
      error($sformatf(
            "read %s 0x%0h: 0x%032h, model 0x%032h (mask 0x%032h)",
            s_ta.tbl.name(),
            s_ta.index,
            rsp.rdata,
            s_ta.exp_data,
            s_ta.exp_mask
            ));
  endfunction

  // ---------------------------------------------------------------------------------------
  // The checks of one decision cycle (after model.eval)
  // ---------------------------------------------------------------------------------------
  function void check_decision(deq_req_t gnt);
    bit any_ready;
    int gp;
    n_cyc++;
    any_ready = 1'b0;
    gp = gnt.vld ? int'(gnt.port) : -1;
    for (int p = 0; p < NP; p++) begin
      bit has_q;
      bit has_closed;
      any_ready |= model.ready[p];
      has_q = 1'b0;
      has_closed = 1'b0;
      for (int i = 0; i < QPP; i++) begin
        if (model.avail[p*QPP+i] && !model.qopen[p*QPP+i]) has_closed = 1'b1;
      end
      if (has_closed) n_qshaper_block++;
      if (model.ch_has[p] && model.credits[p] > 0 && model.paused[p]) n_paused_ready++;
      if (model.ch_has[p] && model.credits[p] == 0) n_credit_block++;
      if (model.ch_has[p] && !model.popen[p]) n_pshaper_block++;
      if (model.held[p]) n_hold_block++;
      if (model.ready[p] && p != gp) begin
        wait_cnt[p]++;
        if (wait_cnt[p] > max_wait) max_wait = wait_cnt[p];
        if (wait_cnt[p] > NP - 1)
          error(
              $sformatf(
              "port %0d ready for %0d cycles without a decision (bound %0d)", p, wait_cnt[p], NP - 1
              ));
      end else wait_cnt[p] = 0;
    end
    if (any_ready) n_ready_cyc++;
    if (any_ready && !gnt.vld) begin
      n_skipped++;
      error("work conservation: a port is ready and no decision is made");
    end
    if (!gnt.vld) return;
    n_dec++;
    if (gp >= NP || int'(gnt.queue) >= QPP) begin
      error($sformatf("decision for port %0d queue %0d out of range", gp, gnt.queue));
      return;
    end
    if (!model.ready[gp])
      error({
            $sformatf(
                "port %0d decided while not ready: has %0b credits %0d",
                gp,
                model.ch_has[gp],
                model.credits[gp]
            ),
            $sformatf(
                " paused %0b shaper open %0b busy %0d",
                model.paused[gp],
                model.popen[gp],
                model.busy[gp]
            )
            });
    else if (int'(gnt.queue) != model.ch_q[gp])
      error($sformatf(
            "port %0d: queue %0d decided, chapter's choice queue %0d (%s)",
            gp,
            gnt.queue,
            model.ch_q[gp],
            model.ch_dwrr[gp] ? "DWRR" : "strict priority"
            ));
    if (model.ch_dwrr[gp]) n_dec_dwrr++;
    if (record_dec) dec_cyc_q[gp*QPP+int'(gnt.queue)].push_back(n - 1);
    if (!model.ch_dwrr[gp]) begin
      for (int i = 0; i < QPP; i++) begin
        int g;
        g = gp * QPP + i;
        if (model.q_dwrr[g] && model.elig[g]) begin
          n_sp_over_dwrr++;
          break;
        end
      end
    end
    if (gp < NMAC && pause_lvl[gp] && !s_pause[gp]) n_dec_pause_edge++;
    dec_win.push_back(meas_on);
  endfunction

  // ---------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------
  task tick();
    deq_req_t req;
    ta_rsp_t  ta_rsp;
    deq_rsp_t rsp;
    bit       cret   [NP];
    int       qp     [TQ];
    int       len;
    @(negedge vif.clk);
    n++;
    req = vif.deq_req;
    ta_rsp = vif.ta_rsp;
    // Model step of the previous cycle.
    if (s_valid) begin
      if (s_rst) begin
        model.reset();
        if (s_ta != null) s_ta.done = 1'b1;
        foreach (wait_cnt[p]) wait_cnt[p] = 0;
        dec_win.delete();
      end else begin
        model.eval(s_qp, s_req, s_pause, s_hold);
        check_decision(req);
        if (s_ta != null) ta_expect(s_ta);
        model.advance(req, s_rsp, s_cret);
        if (s_ta != null) ta_apply_write(s_ta);
        ta_check(ta_rsp);
      end
    end
    if (s_rst && req.vld) error("a request in the cycle after a reset cycle");
    // Inputs of this cycle.
    vif.rst_n = !rst_req;
    // One access outstanding at a time (chapter "Interfaces between units", table-access
    // bus): the next request after the previous one's response.
    ta_busy = (s_ta != null);
    s_ta = null;
    if (!rst_req && ta_q.size() > 0 && !ta_busy) begin
      ita_sch_ta_op op;
      op = ta_q.pop_front();
      op.tag = ta_tag;
      ta_tag++;
      op.req_cyc = n;
      s_ta = op;
      vif.ta_req.vld = 1'b1;
      vif.ta_req.tag = op.tag;
      vif.ta_req.wr = op.wr;
      vif.ta_req.clr = 1'($urandom);
      vif.ta_req.table_id = op.tbl;
      vif.ta_req.index = TA_INDEX_W'(op.index);
      vif.ta_req.wdata = op.wdata;
    end else vif.ta_req = '0;
    foreach (qp[g]) qp[g] = qm.cnt[g];
    if (test != null) test.on_cycle(n, req);
    rsp = qm.rsp_at(n);
    if (rsp.vld) begin
      int g;
      bit w;
      g = int'(rsp.port) * QPP + int'(rsp.queue);
      tot_bytes[g] += rsp.pkt.len;
      tot_frames[g]++;
      w = (dec_win.size() > 0) ? dec_win.pop_front() : 1'b0;
      if (w) begin
        win_bytes[g] += rsp.pkt.len;
        win_frames[g]++;
        win_chg[g] += rsp.pkt.len + model.p_ovh[rsp.port];
        win_pchg[rsp.port] += rsp.pkt.len + model.p_ovh[rsp.port];
      end
    end
    if (!s_rst && !rst_req && !qm.take_req(n, req, len))
      error(
          $sformatf(
          "dequeue request for port %0d queue %0d, which holds no packet left", req.port, req.queue
          ));
    generate_traffic();
    disp.on_rsp(n, rsp);
    disp.step(n, cret);
    if (rst_req) begin
      qm.flush();
      disp.flush();
      foreach (cret[p]) cret[p] = 1'b0;
      rsp = '0;
    end
    for (int g = 0; g < TQ; g++) vif.q_pkts[g] = q_pkts_t'(qp[g]);
    vif.deq_rsp = rsp;
    // Dequeue hold: a one-cycle pulse of the queue manager (a register), never two in a row.
    hold_now = !rst_req && !s_hold && hold_rate > 0 && ($urandom_range(0, 9999) < hold_rate);
    if (hold_now) n_hold++;
    vif.deq_hold = hold_now;
    vif.credit_ret = '0;
    vif.pause = '0;
    for (int p = 0; p < NP; p++) begin
      vif.credit_ret[p] = cret[p];
      if (p < NMAC) vif.pause[p] = pause_lvl[p];
    end
    // Save for the model step in the next cycle.
    s_qp   = qp;
    s_req  = req;
    s_rsp  = rsp;
    s_cret = cret;
    for (int p = 0; p < NP; p++) s_pause[p] = (p < NMAC) ? pause_lvl[p] : 1'b0;
    s_rst   = rst_req;
    s_hold  = hold_now;
    s_valid = 1'b1;
  endtask

  task ticks(longint k);
    repeat (k) tick();
  endtask

  // Backlog: every queue below its backlog target gets one packet in this cycle (more than
  // the queue manager's one enqueue per cycle: the scheduler's occupancy input does not limit
  // it, and with one enqueue per cycle the refill, not the scheduler, would set the shares of
  // backlogged queues once decisions come at one per cycle). Random arrivals: at most one per
  // cycle, the first queue from a rotating pointer that draws one. Tests add their own with
  // qm.enq() in their hook. starved counts cycles of the measurement window in which a queue
  // with a backlog target is empty.
  function void generate_traffic();
    bit st;
    if (rst_req) return;
    st = 1'b0;
    for (int g = 0; g < TQ; g++) begin
      if (fill[g] > 0 && qm.cnt[g] == 0) st = 1'b1;
      if (qm.cnt[g] < fill[g]) qm.enq(g, rand_len(g));
    end
    if (st && meas_on) n_starved++;
    for (int k = 0; k < TQ; k++) begin
      int g;
      g = (gen_ptr + k) % TQ;
      if (load[g] > 0 && $urandom_range(0, 9999) < load[g]) begin
        if (qm.cnt[g] < qm.max_cnt) qm.enq(g, rand_len(g));
        gen_ptr = (g + 1) % TQ;
        return;
      end
    end
  endfunction

  task do_reset(int unsigned hold);
    rst_req = 1'b1;
    ticks(hold);
    rst_req = 1'b0;
    tick();
  endtask

  function void stop_traffic();
    for (int g = 0; g < TQ; g++) begin
      fill[g] = 0;
      load[g] = 0;
    end
  endfunction

  // Every packet dequeued, every response in, every credit back.
  function bit is_drained();
    if (qm.total() != 0 || qm.pipe.size() != 0) return 1'b0;
    for (int p = 0; p < NP; p++) begin
      if (disp.used[p] != 0 || model.credits[p] != SPEC_SLOTS) return 1'b0;
    end
    return 1'b1;
  endfunction

  task drain(longint max_cyc);
    longint k;
    stop_traffic();
    for (int p = 0; p < NP; p++) begin
      pause_lvl[p]  = 1'b0;
      disp.stall[p] = 1'b0;
    end
    k = 0;
    while (!is_drained() && k < max_cyc) begin
      tick();
      k++;
    end
    ticks(8);
    if (!is_drained()) begin
      error($sformatf(
            "not drained after %0d cycles: %0d packets queued, %0d responses due",
            k,
            qm.total(),
            qm.pipe.size()
            ));
      for (int p = 0; p < NP; p++) begin
        $write("drain: port %0d: credits %0d, slots used %0d, waiting %0d,", p, model.credits[p],
               disp.used[p], disp.fifo[p].size());
        $display(" choice %0b/%0d, busy %0d, shaper open %0b", model.ch_has[p], model.ch_q[p],
                 model.busy[p], model.popen[p]);
      end
      for (int g = 0; g < TQ; g++)
      if (qm.cnt[g] != 0)
        $display(
            "drain: queue %0d: %0d packets, avail %0b open %0b dwrr %0b deficit %0d",
            g,
            qm.cnt[g],
            model.avail[g],
            model.qopen[g],
            model.q_dwrr[g],
            model.q_def[g]
        );
    end
  endtask

  function void report();
    $display("MEASURE sch_skipped_eligible = %0d cycles", n_skipped);
    $display("MEASURE sch_ready_port_max_wait = %0d cycles", max_wait);
    $display("MEASURE sch_decisions = %0d decisions", n_dec);
    $write("sch_env: %0d cycles checked, %0d with a ready port, %0d DWRR decisions,", n_cyc,
           n_ready_cyc, n_dec_dwrr);
    $display(" %0d SP over DWRR, %0d round starts (%0d consecutive)", n_sp_over_dwrr,
             model.n_round, model.n_multi_round);
    $write("sch_env: cycles with a blocked port: paused %0d, no credit %0d, port shaper %0d;",
           n_paused_ready, n_credit_block, n_pshaper_block);
    $display(" queue shaper closed %0d; decisions before a pause edge %0d", n_qshaper_block,
             n_dec_pause_edge);
    $display("sch_env: %0d dequeue holds, %0d port cycles held by them", n_hold, n_hold_block);
    $display("sch_env: %0d enqueued, %0d dequeued, %0d table responses, %0d credit returns",
             qm.n_enq, qm.n_deq, n_ta, disp.n_ret);
    if (disp.n_over != 0)
      error($sformatf("%0d dequeue responses found no free descriptor slot", disp.n_over));
    if (qm.n_empty_req != 0)
      error($sformatf("%0d requests for a queue without a packet", qm.n_empty_req));
  endfunction
endclass : ita_sch_env
