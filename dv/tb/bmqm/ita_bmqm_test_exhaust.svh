// ita_bmqm_test_exhaust: buffer exhaustion in the middle of a frame, predicted exactly: with
// the scheduler and the dispatcher stopped no cell is freed, so the model knows the free
// cells before every frame. TBL_BM_STATUS shows the free cells before the frame that runs
// out; that frame needs more, and while its record waits for its held descriptor the table
// shows no free cell: the cells ran out in the middle of the frame (the scoreboard counts
// it). It is dropped (DROP_BUF_EXHAUSTED, queue drop, interrupt; or the error mark's or the
// drop descriptor's reason, which come first); its cells come back (TBL_BM_STATUS); a frame
// of exactly the cells left is enqueued; a frame with none left is dropped with no cell.
// Where the configuration has fewer descriptors than cells, the descriptor pool runs out the
// same way (DROP_NO_DESCRIPTOR). Then a race phase: the buffer filled, then dequeues in every
// cycle and reads with 0-30 % idle cycles while frames arrive with no gaps and no flow
// control, so frees and allocations interleave (either outcome allowed, every other check
// kept).
class ita_bmqm_test_exhaust extends ita_bmqm_test_base;
  int unsigned maxc;
  int unsigned n_mid   = 0;  // exhausted after cells were allocated, checked
  int unsigned n_zero  = 0;  // exhausted with no cell at all, checked
  int unsigned n_exact = 0;  // enqueued with the last free cells
  int unsigned n_nopd  = 0;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("exhaust", env, n_frames);
    maxc = CFG.MAX_FRAME_B / CELL_B;
  endfunction

  function ita_bmqm_frame frame_cells(int unsigned cells);
    ita_bmqm_frame f;
    int unsigned   len;
    len = CELL_B * cells - $urandom_range(0, CELL_B - 1);
    if (len < 60) len = 60;
    if (len > CFG.MAX_FRAME_B) len = CFG.MAX_FRAME_B;
    f = new_frame(len, 1);
    f.desc_delay = $urandom_range(0, 30);
    return f;
  endfunction

  task wait_walk_done();
    ita_bmqm_ta_item           it;
    ita_bm_pkg::bm_ta_status_t s;
    for (int i = 0; i < 1000; i++) begin
      it = new(TBL_BM_STATUS, 0);
      env.ta_access(it);
      s = ita_bm_pkg::bm_ta_status_t'(it.rdata);
      if (s.walk_pending == 0) return;
      env.wait_cycles(20);
    end
    error("walker never finished");
  endtask

  // The free cells that TBL_BM_STATUS shows once the walker is done, against the model.
  task check_free(int unsigned exp, string what, output int got);
    ita_bmqm_ta_item           it;
    ita_bm_pkg::bm_ta_status_t s;
    wait_walk_done();
    it = new(TBL_BM_STATUS, 0);
    env.ta_access(it);
    s   = ita_bm_pkg::bm_ta_status_t'(it.rdata);
    got = int'(s.free_bank0) + int'(s.free_bank1);
    $display("EXHAUST %s: free cells %0d + %0d, model %0d", what, s.free_bank0, s.free_bank1, exp);
    if (it.err || (got != int'(exp))) begin
      error($sformatf("%s: %0d free cells, model %0d", what, got, exp));
    end
  endtask

  // While frame f's record waits for its held descriptor: no free cell, one frame waiting.
  task check_ran_out(ita_bmqm_frame f);
    ita_bmqm_ta_item           it;
    ita_bm_pkg::bm_ta_status_t s;
    longint                    t0;
    t0 = env.vif.cyc;
    while (f.t_last < 0) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > 100000) begin
        error($sformatf("%s: last word never taken", f.str()));
        return;
      end
    end
    env.wait_cycles(8);
    it = new(TBL_BM_STATUS, 0);
    env.ta_access(it);
    s = ita_bm_pkg::bm_ta_status_t'(it.rdata);
    $display("EXHAUST frame %0d written, descriptor held: free cells %0d + %0d, %0d frames wait",
             f.id, s.free_bank0, s.free_bank1, s.frames_pending);
    if (it.err || (s.free_bank0 != 0) || (s.free_bank1 != 0) || (s.frames_pending != 1) ||
        (s.desc_pending != 0) || (f.t_adm >= 0)) begin
      error($sformatf(
            "%s: with its descriptor held, free %0d + %0d, frames %0d, descriptors %0d",
            f.str(),
            s.free_bank0,
            s.free_bank1,
            s.frames_pending,
            s.desc_pending
            ));
    end else begin
      f.free0_seen = 1;
    end
  endtask

  task wait_adm(ita_bmqm_frame f);
    longint t0;
    t0 = env.vif.cyc;
    while (f.t_adm < 0) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > 400000) begin
        error($sformatf("%s never admitted", f.str()));
        return;
      end
    end
  endtask

  // kind 0: plain forward, 1: error mark, 2: drop descriptor on the frame that runs out.
  task cell_scenario(int kind);
    ita_bmqm_frame f;
    int unsigned   rem;
    int unsigned   c;
    int            got;
    env.sb.flow_ctl = 0;
    env.sched.stop = 1;
    env.disp.stall = 1;
    rem = env.ncells;
    while (rem > maxc - 1) begin
      c = $urandom_range(maxc / 2, maxc);
      if (c >= rem) c = rem - 1;
      f = frame_cells(c);
      rem -= f.ncells();
      send(f);
    end
    // 1 <= rem < maxc: this frame gets rem cells and then finds none.
    wait_admitted();
    check_free(rem, "before the frame that runs out", got);
    c = $urandom_range(rem + 1, maxc);
    f = frame_cells(c);
    if (f.ncells() <= rem) f = frame_cells(rem + 1);
    f.exh = ita_bmqm_frame::EXH_MUST;
    f.close_after = 1;
    f.desc_hold = 1;
    f.free_before = got;
    // With multicast kinds in the run, the frame that runs out is one of them (exhaustion in
    // the middle of a multicast frame: no copy, no reference, every written cell back).
    if (mc_pct > 0) make_mc(f);
    if (kind == 1) set_err(f, $urandom_range(0, 1));
    if (kind == 2) set_drop(f);
    $display("EXHAUST scenario %0d: %0d cells left, frame %0d needs %0d", kind, rem, f.id,
             f.ncells());
    send(f);
    check_ran_out(f);
    f.desc_hold = 0;
    wait_adm(f);
    n_mid++;
    check_free(rem, "after the frame that ran out", got);
    // A frame of exactly the cells left is enqueued, then one cell is too many.
    if (rem <= maxc) begin
      f = frame_cells(rem);
      f.close_after = 1;
      send(f);
      wait_adm(f);
      if (f.enqueued) n_exact++;
      check_free(0, "after the frame of the last cells", got);
      f = frame_cells(1);
      f.exh = ita_bmqm_frame::EXH_MUST;
      f.close_after = 1;
      send(f);
      wait_adm(f);
      n_zero++;
      check_free(0, "after the frame with no cell", got);
    end
    env.sb.flow_ctl = 1;
    env.drain();
    env.leak_check($sformatf("after exhaustion scenario %0d", kind));
  endtask

  // The descriptor pool runs out first (a configuration with fewer descriptors than cells).
  task pd_scenario();
    ita_bmqm_frame f;
    ita_bmqm_frame l[$];
    int unsigned enq0;
    env.sched.stop = 1;
    env.disp.stall = 1;
    env.drv.gap_pct = 0;
    enq0 = env.sb.n_enq;
    for (int i = 0; i < int'(env.npds) + 6; i++) begin
      f = frame_cells(1);
      f.desc_delay = 0;
      if (i == int'(env.npds) + 3) set_err(f, 0);
      if (i == int'(env.npds) + 4) set_drop(f);
      l.push_back(f);
      send(f);
    end
    wait_admitted();
    foreach (l[i]) begin
      drop_reason_e exp;
      exp = (i < int'(env.npds)) ? DROP_NONE : (l[i].static_drop() != DROP_NONE) ?
          l[i].static_drop() : DROP_NO_DESCRIPTOR;
      if (l[i].drop != exp)
        error($sformatf("%s: %s, expected %s", l[i].str(), l[i].drop.name(), exp.name()));
      if (l[i].drop == DROP_NO_DESCRIPTOR) n_nopd++;
    end
    if (env.sb.n_enq - enq0 != env.npds) error("descriptor pool: not every descriptor used");
    env.drv.gap_pct = 10;
    env.drain();
    env.leak_check("after the descriptor pool ran out");
  endtask

  // Fill the buffer with the dispatcher stopped, then let it read while frames keep coming:
  // cells are freed and taken in the same cycles, a new cell often has one bank to go to.
  task race_phase(int unsigned n);
    ita_bmqm_frame f;
    int unsigned   used;
    env.sb.flow_ctl = 0;
    env.sched.stop  = 1;
    env.disp.stall  = 1;
    used            = 0;
    while (used + maxc < env.ncells) begin
      f = frame_cells($urandom_range(maxc / 2, maxc));
      f.exh = ita_bmqm_frame::EXH_MAY;
      used += f.ncells();
      send(f);
    end
    env.sched.stop    = 0;
    env.disp.stall    = 0;
    env.disp.idle_pct = $urandom_range(0, 30);
    env.sched.deq_pct = 100;
    env.drv.gap_pct   = 0;
    long_pct          = 40;
    for (int unsigned i = 0; i < n; i++) begin
      f = new_frame();
      f.exh = ita_bmqm_frame::EXH_MAY;
      send(f);
    end
    wait_admitted(4_000_000);
    env.sb.flow_ctl   = 1;
    env.disp.idle_pct = 10;
    env.drv.gap_pct   = 10;
  endtask

  task body();
    env.leak_check("before exhaustion");
    if (env.npds < env.ncells) begin
      pd_scenario();
      pd_scenario();
    end
    for (int k = 0; k < 3; k++) cell_scenario(k);
    cell_scenario(0);
    race_phase(n_frames);
  endtask

  virtual function void check_goals();
    int unsigned by_exh;
    int unsigned by_err;
    by_exh = env.sb.n_exh_mid_by[DROP_BUF_EXHAUSTED];
    by_err = env.sb.n_exh_mid_by[DROP_MAC_ERROR] + env.sb.n_exh_mid_by[DROP_OVERSIZE];
    require(n_mid == 4 && env.sb.n_exh_mid == 4,
            "buffer exhausted in the middle of a frame, seen through table access, 4 times");
    require(by_exh == 2 && by_err == 1 && env.sb.n_exh_mid - by_exh - by_err == 1,
            "... dropped for the exhaustion twice, for the error mark and the drop descriptor");
    require(n_exact > 0 && n_zero > 0, "last free cells used, and no free cell at a frame's start");
    require(env.sb.n_drop[DROP_BUF_EXHAUSTED] >= 2, "DROP_BUF_EXHAUSTED with its queue drop");
    if (env.npds < env.ncells) require(n_nopd > 0, "DROP_NO_DESCRIPTOR");
    if (mc_pct > 0) begin
      $display("SUMMARY multicast kinds exhausted in the middle: %0d", env.sb.n_exh_mid_mc);
      require(env.sb.n_exh_mid_mc >= 3, "multicast frames exhausted in their middle, 3 times");
    end
  endfunction
endclass : ita_bmqm_test_exhaust
