// ita_bmqm_test_bank: the bank rule of the buffer manager under a read load that keeps one
// bank busy (specification, chapter "Buffer manager", Function and Hazards). The scheduler
// and the dispatcher's regular reads are stopped; the dispatcher reads the first cell of one
// enqueued frame again and again (no free), so that bank is read in most cycles. New cells go
// to the other bank until it has no free cell; then every new cell must go to the read bank,
// is held back by a read, wins the next cycle over the new read (which is queued) and waits
// behind queued reads. A window with a read in every cycle follows: a write held back 16
// cycles in a row raises the read hold and goes two cycles after it ("Buffer manager", Read
// hold; the bound on the held write's wait is not measured here). Once every frame is
// written, the reads go on in every cycle and a TBL_BM_CELL read of the read cell finds no
// idle slot of its bank: after its wait it claims the bank (the probe checks the wait and
// counts the claim; the bench checks the data). The probe checks every cycle; the bench
// checks the repeated read's data and link entry, and, after the load, the frames byte for
// byte and that every cell and descriptor is back. A random run with table reads beside it
// ends the test.
class ita_bmqm_test_bank extends ita_bmqm_test_base;
  int unsigned n_rounds = 0;
  int unsigned n_claims = 0;  // directed table reads that the probe saw claim the bank

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("bank", env, n_frames);
    drop_pct = 0;
  endfunction

  // Wait for the admission of frame f.
  task wait_adm(ita_bmqm_frame f);
    longint t0;
    t0 = env.vif.cyc;
    while (f.t_adm < 0) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > 200000) begin
        error($sformatf("%s never admitted", f.str()));
        return;
      end
    end
  endtask

  task one_round(int unsigned pct);
    ita_bmqm_frame h;
    ita_bmqm_frame f;
    int unsigned   win0;
    int unsigned   claims0;
    int unsigned   maxc;
    int            q;
    maxc = CFG.MAX_FRAME_B / CELL_B;
    env.sched.stop = 1;
    env.disp.stall = 1;
    env.drv.gap_pct = 0;
    // The frame whose first cell is read again and again; its queue is not dequeued.
    q = $urandom_range(0, env.tq - 1);
    h = new_frame($urandom_range(60, 3 * CELL_B), 1);
    set_forward(h, q);
    h.close_after = 1;
    send(h);
    wait_adm(h);
    if (!h.enqueued) return;
    env.sched.lock[q] = 1;
    env.disp.set_hammer(h, pct);
    $display("BANK round %0d at cycle %0d: reads of cell %0d (bank %0d) in %0d%% of the cycles",
             n_rounds, env.vif.cyc, h.enq.pkt.head, h.enq.pkt.head[$clog2(env.ncells)-1], pct);
    win0 = env.vif.pr_held_win;
    // Fill the buffer up to the bench's limit (no exhaustion), long frames first.
    while ((env.sb.cells_ub + 2 * int'(maxc) < int'(env.ncells)) &&
           (env.vif.pr_held_win < win0 + 200)) begin
      // One frame at a time, so that the limit is checked against every placed frame.
      while (env.drv.todo.size() != 0) @(posedge env.vif.clk);
      f = new_frame(
          (env.sb.cells_ub + 4 * int'(maxc) < int'(env.ncells)) ? $urandom_range(
              CFG.MAX_FRAME_B / 2, CFG.MAX_FRAME_B
          ) : -1,
          1
      );
      send(f);
    end
    // A read in every cycle for a while: a write bound to the read bank waits.
    env.disp.hammer_pct = 100;
    env.wait_cycles(300);
    env.disp.hammer_pct = pct;
    env.wait_cycles(200);
    wait_admitted(1_000_000);
    $display("BANK round %0d: %0d held writes won a new read's bank", n_rounds,
             env.vif.pr_held_win - win0);
    // No write pending now. A few cycles without reads empty the read queue; then, with a
    // read of the cell's bank in every cycle, a table read of that cell waits and claims the
    // bank (the new read of that cycle is queued).
    env.disp.hammer_pct = 0;
    env.wait_cycles(4);
    env.disp.hammer_pct = 100;
    env.wait_cycles(8);
    claims0 = env.vif.pr_ta_claims;
    check_quarter(h, h.enq.pkt.head, 0);
    env.wait_cycles(4);
    if (env.vif.pr_ta_claims > claims0) n_claims++;
    $display("BANK round %0d: table read of the read cell, %0d claims of a bank", n_rounds,
             env.vif.pr_ta_claims - claims0);
    env.disp.hammer_pct = pct;
    env.disp.set_hammer(null, 0);
    env.sched.lock[q] = 0;
    env.drv.gap_pct   = 10;
    env.drain();
    env.leak_check($sformatf("after bank round %0d", n_rounds));
    n_rounds++;
  endtask

  task body();
    bit ta_busy;
    one_round(85);
    one_round(60);
    // Random traffic with table reads beside it.
    ta_run = 1;
    fork
      begin
        ta_busy = 1;
        ta_background();
        ta_busy = 0;
      end
    join_none
    env.disp.idle_pct = 0;
    send_random(n_frames);
    wait_admitted(2_000_000);
    ta_run = 0;
    while (ta_busy) @(posedge env.vif.clk);
    env.disp.idle_pct = 10;
  endtask

  virtual function void check_goals();
    require(env.disp.n_hammer > 0, "repeated reads of one cell");
    require(env.vif.pr_held > 0, "cell writes held back by a read");
    require(env.vif.pr_held_win > 0, "a held cell write that takes the bank of a new read");
    require(env.vif.pr_queued > 0, "new reads queued behind a held write or a queued read");
    require(env.vif.pr_wr_beside_rd > 0, "cell writes beside a read of the other bank");
    require(env.vif.pr_pref > 0, "new cells without a read on the bank with more free cells");
    require(n_claims == 2, "a table cell read that claims the bank of a read in every cycle");
    require(n_ta_queue_tr > 0 && n_ta_cell_tr > 0, "table reads while frames are in flight");
  endfunction
endclass : ita_bmqm_test_bank
