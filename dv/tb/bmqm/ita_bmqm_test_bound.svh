// ita_bmqm_test_bound: the wait bounds of the buffer manager under an unbroken stream of cell
// reads (chapter "Buffer manager", Wait bounds and Read hold), with the read hold honoured by
// the dispatcher model. The scheduler is stopped; the dispatcher reads the first cell of one
// enqueued frame in every cycle except the cycle after each hold (no free, no dereference), so
// that its bank and the link RAM's read port are taken in every other cycle. Frames of the
// random mix (Lab-min: 60 to 384 bytes; Edge-switch: 1,519 bytes to the largest frame),
// multicast kinds and drop descriptors among them, are written meanwhile until five eighths of
// the buffer are taken (a new cell goes to the read bank once the other has none, so writes
// wait for the read bank). Asserted by the bench: the longest run of cycles one cell write
// was held back (bank probe) is at most BM_CLAIM_MAX = 96; every frame placed
// gets its outcome while the reads go on (the join does not stall); the cells of the frames
// dropped meanwhile are back (TBL_BM_STATUS, nothing waiting for the walker) within
// 96 cycles per walker step (two steps per cell: link read and push) after the last drop.
// Not exercised: the wait of a final of the reference count (it waits only for cell reads
// carrying a dereference, and the stream here carries none).
class ita_bmqm_test_bound extends ita_bmqm_test_base;
  int unsigned walk_wait  = 0;
  int unsigned drop_cells = 0;
  int unsigned n_rounds   = 0;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("bound", env, n_frames);
    drop_pct = 30;
    if (mc_pct == 0) mc_pct = 30;
    long_pct = 0;
  endfunction

  task one_round();
    ita_bmqm_frame             h;
    ita_bmqm_frame             f;
    ita_bmqm_ta_item           it;
    ita_bm_pkg::bm_ta_status_t s;
    int                        q;
    int unsigned               nd0;
    longint                    t0;
    int unsigned               placed;
    int                        fill;
    fill = int'(env.ncells) / 2 + int'(env.ncells) / 8;
    env.sched.stop = 1;
    env.disp.stall = 1;
    q = $urandom_range(0, env.tq - 1);
    h = new_frame($urandom_range(60, 3 * CELL_B), 1);
    set_forward(h, q);
    h.close_after = 1;
    send(h);
    while (h.t_adm < 0) @(posedge env.vif.clk);
    if (!h.enqueued) return;
    env.sched.lock[q] = 1;
    env.disp.set_hammer(h, 100);
    nd0 = env.sb.walk.size();
    placed = 0;
    // Frames until the bank that is not read has run out and new cells must go to the read
    // bank (five eighths of the buffer); nothing is read meanwhile.
    while ((env.sb.cells_ub + ((env.ncells <= 256) ? 8 : 64) < fill) && (placed < n_frames)) begin
      f = new_frame(
          (env.ncells <= 256) ? $urandom_range(
              60, 6 * CELL_B
          ) : $urandom_range(
              1519, CFG.MAX_FRAME_B)
      );
      if (f.static_drop() != DROP_NONE) drop_cells += f.ncells();
      send(f);
      placed++;
    end
    wait_admitted(200000);
    // The walker under the reads: nothing waits for it within the bound.
    t0 = env.vif.cyc;
    do begin
      it = new(TBL_BM_STATUS, 0);
      env.ta_access(it);
      s = ita_bm_pkg::bm_ta_status_t'(it.rdata);
    end while ((s.walk_pending != 0) && (env.vif.cyc - t0 < 2 * SPEC_CLAIM_MAX * drop_cells + 200));
    walk_wait = env.vif.cyc - t0;
    $display("BOUND round %0d: %0d frames placed under reads, walker done %0d cycles after %s",
             n_rounds, placed, walk_wait, $sformatf("the last outcome (%0d dropped cells so far)",
                                                    drop_cells));
    if (s.walk_pending != 0) begin
      error($sformatf(
            "walker still holds %0d frames %0d cycles after the last outcome",
            s.walk_pending,
            walk_wait
            ));
    end
    env.disp.set_hammer(null, 0);
    env.sched.lock[q] = 0;
    env.sched.stop = 0;
    env.disp.stall = 0;
    env.drain();
    n_rounds++;
  endtask

  task body();
    for (int i = 0; i < 3; i++) one_round();
  endtask

  virtual function void check_goals();
    $display("SUMMARY bound: longest held write %0d cycles (bound %0d), %0d holds, %0d held cycles",
             env.vif.pr_held_max, SPEC_CLAIM_MAX, env.disp.n_hold, env.vif.pr_held);
    if (env.vif.pr_held_max > SPEC_CLAIM_MAX) begin
      error($sformatf(
            "a cell write held back %0d cycles, bound %0d", env.vif.pr_held_max, SPEC_CLAIM_MAX));
    end
    require(env.disp.n_hold > 0, "read holds under the unbroken stream of reads");
    require(env.vif.pr_held > 0, "cell writes held back by the reads");
    require(drop_cells > 0, "frames dropped under the reads (walker)");
    require(env.sb.n_mc_frames > 0, "multicast frames under the reads");
  endfunction
endclass : ita_bmqm_test_bound
