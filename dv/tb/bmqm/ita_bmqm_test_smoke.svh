// ita_bmqm_test_smoke: directed latency measurements on an idle pair of units (each printed
// as the measured minimum and maximum against the chapter's figure), table writes and reads
// on the idle buffer, then a short random run with table reads beside it, counted as reads
// under traffic only when frames were in flight at their request.
class ita_bmqm_test_smoke extends ita_bmqm_test_base;
  // Measured latencies: samples, minimum, maximum
  int unsigned n_d2e       = 0;
  int unsigned d2e_lo      = 1000;
  int unsigned d2e_hi      = 0;
  int unsigned n_l2e       = 0;
  int unsigned l2e_lo      = 1000;
  int unsigned l2e_hi      = 0;
  int unsigned n_l2e_flush = 0;
  int unsigned l2ef_lo     = 1000;
  int unsigned l2ef_hi     = 0;
  int unsigned n_byp       = 0;
  int unsigned byp_lo      = 1000;
  int unsigned byp_hi      = 0;
  bit          ta_busy     = 0;
  // Cycles from the last word to the descriptor in the first measurement: long enough that
  // the scoreboard's own descriptor-to-enqueue measurement counts these frames too.
  localparam int unsigned D2E_HOLD = 64;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("smoke", env, n_frames);
    lat_byp = 1;
    lat_d2e = 1;
  endfunction

  static function void minmax(int unsigned v, ref int unsigned n, ref int unsigned lo,
                              ref int unsigned hi);
    n++;
    if (v < lo) lo = v;
    if (v > hi) hi = v;
  endfunction

  // Wait until frame f has an admission (or a dequeue response, with rsp set).
  task wait_frame(ita_bmqm_frame f, bit rsp = 0, longint limit = 100000);
    longint t0;
    t0 = env.vif.cyc;
    while ((rsp ? f.t_rsp : f.t_adm) < 0) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > limit) begin
        error($sformatf("%s never %s", f.str(), rsp ? "dequeued" : "admitted"));
        return;
      end
    end
  endtask

  // Would a frame of len bytes on lane l need the flush cycle?
  function bit flush_of(int unsigned lane, int unsigned len);
    int unsigned last;
    last = 8 * lane + len - 1;
    return (lane != 0) && (last >= env.nbytes) && (((last % env.nbytes) / 8) >= lane);
  endfunction

  task latency_phase();
    ita_bmqm_frame f;
    int unsigned   len;
    int unsigned   exp;
    env.sched.stop  = 1;
    env.disp.stall  = 1;
    env.drv.gap_pct = 0;
    // Descriptor to enqueue: the frame is written before its descriptor comes.
    for (int i = 0; i < 8; i++) begin
      f = new_frame(-1, 1);
      f.desc_hold = 1;
      f.close_after = 1;
      send(f);
      while (f.t_last < 0) @(posedge env.vif.clk);
      env.wait_cycles(D2E_HOLD);
      f.desc_hold = 0;
      wait_frame(f);
      if (f.t_adm < 0) continue;
      minmax(f.t_adm - f.t_desc, n_d2e, d2e_lo, d2e_hi);
      if (f.t_adm - f.t_desc != SPEC_D2E_LAT) begin
        error(
            $sformatf(
            "descriptor to enqueue %0d cycles, specification %0d", f.t_adm - f.t_desc, SPEC_D2E_LAT
            ));
      end
    end
    env.lat_line("descriptor to enqueue, directed (frame written first)", n_d2e, d2e_lo, d2e_hi,
                 SPEC_D2E_LAT, 1);
    // Last word to enqueue: the descriptor is there before the frame's words.
    for (int lane = 0; lane < int'(env.nbytes / 8); lane++) begin
      for (int fl = 0; fl < 2; fl++) begin
        if (lane == 0 && fl == 1) continue;
        do len = $urandom_range(60, 400); while (flush_of(lane, len) != fl);
        f = new(next_id++, len);
        f.set_src($urandom_range(0, CFG.NPORTS));
        set_forward(f, rand_queue());
        f.force_lane  = lane;
        f.close_after = 1;
        env.drv.hold  = 1;
        send(f);
        while (f.t_desc < 0) @(posedge env.vif.clk);
        env.wait_cycles(10);
        env.drv.hold = 0;
        wait_frame(f);
        if (f.t_adm < 0) continue;
        exp = f.flush ? SPEC_L2E_FLUSH_LAT : SPEC_L2E_LAT;
        if (f.flush != fl) error("flush case not built as intended");
        if (f.t_adm - f.t_last != exp) begin
          error({
                $sformatf("lane %0d, %0d bytes, flush %0d: ", lane, len, f.flush),
                $sformatf(
                    "last word to enqueue %0d cycles, specification %0d", f.t_adm - f.t_last, exp
                )
                });
        end
        if (f.flush) minmax(f.t_adm - f.t_last, n_l2e_flush, l2ef_lo, l2ef_hi);
        else minmax(f.t_adm - f.t_last, n_l2e, l2e_lo, l2e_hi);
      end
    end
    env.lat_line("last word to enqueue, descriptor first, no flush cycle", n_l2e, l2e_lo, l2e_hi,
                 SPEC_L2E_LAT, 1);
    env.lat_line("last word to enqueue, descriptor first, with the flush cycle", n_l2e_flush,
                 l2ef_lo, l2ef_hi, SPEC_L2E_FLUSH_LAT, 1);
    // Enqueue to dequeue response through the bypass of an empty queue.
    env.disp.stall = 0;
    for (int i = 0; i < 4; i++) begin
      int q;
      do
      q = $urandom_range(0, env.tq - 1);
      while (env.sb.mq[q].size() != 0 || env.sched.avail[q] != 0);
      env.sched.force_q = q;
      f = new_frame(-1, 1);
      set_forward(f, q);
      send(f);
      wait_frame(f, 1);
      env.sched.force_q = -1;
      if (f.t_rsp < 0) continue;
      minmax(f.t_rsp - f.t_adm, n_byp, byp_lo, byp_hi);
      if (f.t_rsp - f.t_adm != SPEC_DEQ_LAT) begin
        error($sformatf(
              "enqueue to dequeue response through the bypass %0d cycles, specification %0d",
              f.t_rsp - f.t_adm,
              SPEC_DEQ_LAT
              ));
      end
    end
    env.lat_line("enqueue to dequeue response through the bypass, directed", n_byp, byp_lo, byp_hi,
                 SPEC_DEQ_LAT, 1);
    env.sched.stop  = 0;
    env.drv.gap_pct = 10;
    env.drain();
  endtask

  // Cell and link writes and reads on the idle buffer (the cells are free).
  task ta_idle_phase();
    ita_bmqm_ta_item         it;
    int unsigned             c;
    int unsigned             q;
    int unsigned             q2;
    logic            [127:0] other;
    logic            [127:0] v;
    for (int i = 0; i < 4; i++) begin
      c  = $urandom_range(0, env.ncells - 1);
      q  = $urandom_range(0, 3);
      q2 = (q + $urandom_range(1, 3)) % 4;
      it = new(TBL_BM_CELL, {c, 2'(q2)});
      env.ta_access(it);
      other = it.rdata;
      v = {$urandom, $urandom, $urandom, $urandom};
      it = new(TBL_BM_CELL, {c, 2'(q)}, 1, v);
      env.ta_access(it);
      if (it.err) error("TBL_BM_CELL write answered err");
      it = new(TBL_BM_CELL, {c, 2'(q)});
      env.ta_access(it);
      if (it.err || it.rdata != v)
        error($sformatf("TBL_BM_CELL {%0d,%0d} read %h after writing %h", c, q, it.rdata, v));
      it = new(TBL_BM_CELL, {c, 2'(q2)});
      env.ta_access(it);
      if (it.rdata != other) error("TBL_BM_CELL write changed another quarter of the cell");
      v  = 128'($urandom_range(0, env.ncells - 1));
      it = new(TBL_BM_LINK, c, 1, v);
      env.ta_access(it);
      it = new(TBL_BM_LINK, c);
      env.ta_access(it);
      if (it.err || it.rdata != v)
        error($sformatf("TBL_BM_LINK[%0d] read %0d after writing %0d", c, it.rdata, v));
      n_ta_cell += 3;
      n_ta_link += 2;
    end
    for (int i = 0; i < 6; i++) ta_errors();
  endtask

  task body();
    latency_phase();
    ta_idle_phase();
    env.leak_check("after the directed phase");
    ta_run = 1;
    fork
      begin
        ta_busy = 1;
        ta_background();
        ta_busy = 0;
      end
    join_none
    send_random(n_frames);
    wait_admitted();
    ta_run = 0;
    while (ta_busy) @(posedge env.vif.clk);
  endtask

  virtual function void check_goals();
    require(
        n_d2e == 8 && n_l2e == env.nbytes / 8 && n_l2e_flush == env.nbytes / 8 - 1 && n_byp == 4,
        "every directed latency measured");
    require(n_ta_queue_tr > 0 && n_ta_pd_tr > 0 && n_ta_cell_tr > 0,
            "table reads while frames are in flight");
  endfunction
endclass : ita_bmqm_test_smoke
