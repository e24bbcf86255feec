// ita_bmqm_test_claim: a TBL_BM_CELL read under a stream of cell reads of its bank in every
// cycle (specification, chapter "Buffer manager", Tables and Read hold: a cell access is
// served in a cycle its bank is idle, after 16 cycles it claims the bank, the new read of that
// cycle is queued; where the queued read holds the bank at the claim, it raises the read hold
// and takes the bank two cycles after it; the response comes two cycles after the service).
// With the scheduler and the regular reads stopped, the dispatcher model reads the first cell
// of one enqueued frame in every cycle, without free, except in the cycle after a read hold.
// Each round: the reads pause for 4 cycles (the read queue is empty), then go on in every
// cycle; table read A of that cell must be answered within LIMIT_A cycles of its request (the
// claim finds its slot); table read B of the same cell follows right after A's answer, while
// the read queue holds the read that A's claim displaced and the stream goes on: it needs the
// hold and must be answered within LIMIT_B cycles, with a hold seen in the round. B's hold
// comes more than 32 cycles after the previous round's, so the gap never delays it. The
// stream stops after STREAM_MAX cycles, so that a read that did not claim is answered and
// the run ends. Both answers must carry the frame's bytes. Drain and leak check at the end.
class ita_bmqm_test_claim extends ita_bmqm_test_base;
  // Request in cycle r to response ("Buffer manager", Read hold, Bounds; Pipeline and
  // latency): the claim in r+17 finds its slot, response two cycles after the service: at most
  // 19 (BM_TA_WAIT + 3). With the read hold the cell access is served in r+20, its response
  // two cycles later: 22 (BM_TA_WAIT + 6).
  localparam int unsigned LIMIT_A = SPEC_TA_WAIT + 3;
  localparam int unsigned LIMIT_B = SPEC_TA_WAIT + 6;
  localparam int unsigned STREAM_MAX = 400;
  int unsigned n_a = 0;  // first reads answered within the limit
  int unsigned n_b = 0;  // reads after a claim answered within the limit
  int unsigned n_rounds = 0;
  int unsigned lat_a_max = 0;
  int unsigned lat_b_max = 0;
  int unsigned n_hold_rounds = 0;  // rounds with at least one read hold during read B

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("claim", env, n_frames);
    drop_pct = 0;
  endfunction

  // One table read of quarter qt of frame f's first cell; returns its request-to-response
  // time and checks its bytes.
  task read_cell(ita_bmqm_frame f, int unsigned qt, output int unsigned lat);
    ita_bmqm_ta_item it;
    int unsigned     off;
    it = new(TBL_BM_CELL, {f.enq.pkt.head, 2'(qt)});
    env.ta_access(it);
    lat = int'(it.t_rsp - it.t_req);
    if (it.err) error("TBL_BM_CELL read answered err");
    off = 16 * qt;
    for (int unsigned i = 0; i < 16 && off + i < f.len; i++) begin
      if (it.rdata[8*i+:8] != f.data[off+i]) begin
        error($sformatf(
              "TBL_BM_CELL {%0d, %0d} of %s: byte %0d = %02h, frame byte %0d = %02h",
              f.enq.pkt.head,
              qt,
              f.str(),
              i,
              it.rdata[8*i+:8],
              off + i,
              f.data[off+i]
              ));
        break;
      end
    end
  endtask

  task one_round(ita_bmqm_frame h);
    int unsigned lat_a;
    int unsigned lat_b;
    int unsigned qmax;
    int unsigned holds0;
    bit          b_done;
    qmax = (h.len > 48) ? 3 : (h.len - 1) / 16;
    // Empty the read queue, then a read of the cell's bank in every cycle.
    env.disp.hammer_pct = 0;
    env.wait_cycles(4);
    env.disp.hammer_pct = 100;
    env.wait_cycles(8);
    read_cell(h, $urandom_range(0, qmax), lat_a);
    b_done = 0;
    holds0 = env.disp.n_hold;
    fork
      begin
        read_cell(h, $urandom_range(0, qmax), lat_b);
        b_done = 1;
      end
      begin
        for (int i = 0; i < int'(STREAM_MAX) && !b_done; i++) @(posedge env.vif.clk);
        env.disp.hammer_pct = 0;
      end
    join
    $display("CLAIM round %0d: table read A answered %0d cycles after its request (limit %0d), %s",
             n_rounds, lat_a, LIMIT_A, $sformatf("B %0d (limit %0d), %0d read holds during B",
                                                 lat_b, LIMIT_B, env.disp.n_hold - holds0));
    if (env.disp.n_hold > holds0) n_hold_rounds++;
    else error("no read hold while table read B waited under a read of its bank in every cycle");
    if (lat_a > lat_a_max) lat_a_max = lat_a;
    if (lat_b > lat_b_max) lat_b_max = lat_b;
    if (lat_a <= LIMIT_A) n_a++;
    else error($sformatf("table read A: %0d cycles to its answer, limit %0d", lat_a, LIMIT_A));
    if (lat_b <= LIMIT_B) begin
      n_b++;
    end else begin
      error($sformatf(
            "table read B, after A's claim, with a read of its bank in every cycle: %0d %s %0d",
            lat_b,
            "cycles to its answer (the stream stopped after its limit), limit",
            LIMIT_B
            ));
    end
    n_rounds++;
  endtask

  task body();
    ita_bmqm_frame h;
    int            q;
    env.sched.stop = 1;
    env.disp.stall = 1;
    env.drv.gap_pct = 0;
    q = $urandom_range(0, env.tq - 1);
    h = new_frame($urandom_range(60, 3 * CELL_B), 1);
    set_forward(h, q);
    h.close_after = 1;
    send(h);
    wait_admitted();
    if (!h.enqueued) begin
      error($sformatf("%s not enqueued", h.str()));
      return;
    end
    env.sched.lock[q] = 1;
    env.disp.set_hammer(h, 0);
    for (int i = 0; i < 4; i++) one_round(h);
    env.disp.set_hammer(null, 0);
    env.sched.lock[q] = 0;
    env.drv.gap_pct   = 10;
  endtask

  virtual function void check_goals();
    $display("SUMMARY claim: read A answered within the limit %0d of %0d (max %0d cycles), %s",
             n_a, n_rounds, lat_a_max, $sformatf("read B %0d of %0d (max %0d cycles)", n_b,
                                                 n_rounds, lat_b_max));
    require(n_rounds == 4 && env.vif.pr_ta_claims > 0, "table reads under a read in every cycle");
    require(n_hold_rounds == n_rounds, "a read hold for table read B in every round");
  endfunction
endclass : ita_bmqm_test_claim
