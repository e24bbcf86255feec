// ita_bmqm_test_reserve: many live multicast frames (chapter "Buffer manager", Multicast
// references, release queue; Join). Short forwarded frames (one or two cells) with a copy to
// the CPU port are written, one per two cells of the buffer (Edge-switch 8,192, Lab-min 128):
// their unicast copies go to one queue locked against dequeues, their CPU copies are dequeued
// and read, so every frame stays live (one copy not yet dereferenced) and its cells stay
// taken. The join must hand every one of them to the replicator while none is released, and
// then take short unicast frames behind them (dequeued and read as usual): every frame placed
// must be joined (multicast) or have its outcome (unicast), with never GAP cycles without one,
// while the queue stays locked. With everything else idle, the live frames, release-queue
// entries and waiting finals in TBL_BM_ADM must equal the model's (every frame handed over and
// none released), and a sample of the live frames' cells is read through TBL_BM_CELL. Then
// the queue is unlocked: the copies are read and dereferenced, each frame is released at its
// last dereference (into the release queue, until the walker takes it), and the leak check at
// the end of the run reads every cell back in the free lists and the reference state clean
// (TBL_BM_ADM: no live frame, no release-queue entry, no final waiting).
class ita_bmqm_test_reserve extends ita_bmqm_test_base;
  // Cycles without a join (or an outcome) that fail a phase while its frames are pending
  localparam int unsigned GAP = 2000;
  int unsigned live_n;
  int unsigned uc_n;
  int unsigned n_mc_ok      = 0;  // multicast frames handed over while none was released
  int unsigned n_uc_ok      = 0;  // unicast frames behind them with their outcome in time
  int unsigned adm_live     = 0;  // TBL_BM_ADM live multicast frames at the check
  int unsigned max_relq     = 0;  // most release-queue entries seen while the copies drain
  int unsigned n_relq_reads = 0;
  longint      uc_wait_max  = 0;  // longest wait of a frame behind: last word to outcome
  int unsigned n_cells_chk  = 0;  // cell quarters of live frames read through TBL_BM_CELL
  local int    hold_q;

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("reserve", env, n_frames);
    live_n = env.ncells / 2;
    uc_n = (n_frames > 0) ? n_frames : 200;
    drop_pct = 0;
  endfunction

  // Frames of list l not yet joined (multicast kinds) or without their outcome (unicast)
  function int unsigned pending(ita_bmqm_frame l[$]);
    int unsigned n;
    n = 0;
    foreach (l[i]) begin
      if (l[i].is_mc_kind() ? (l[i].t_join < 0) : (l[i].t_adm < 0)) n++;
    end
    return n;
  endfunction

  // Nothing in flight but the locked queue's copies: every other frame joined, decided,
  // dequeued and read.
  function bit others_idle();
    if (!env.drv.idle() || env.sb.adm_q.size() != 0 || env.sb.uc_q.size() != 0) return 0;
    if (env.sb.exp_copies.size() != 0 || env.sb.dq.size() != 0 || !env.disp.idle()) return 0;
    foreach (env.sb.mq[q]) if ((q != hold_q) && (env.sb.mq[q].size() != 0)) return 0;
    return 1;
  endfunction

  // Hand the frames of list l to the driver (a process of its own, since the input stalls
  // when the join waits) and wait until every one is joined (multicast) or has its outcome
  // (unicast). The join keeps taking frames: a wait of GAP cycles without a join or outcome
  // while frames of l are pending fails the phase; then the locked queue is released so
  // that the run can drain, and ok is 0.
  task automatic phase(ita_bmqm_frame l[$], string what, output bit ok);
    bit          sent;
    longint      t0;
    longint      t_last;
    int unsigned left;
    int unsigned prev;
    int unsigned live;
    int unsigned relq;
    int unsigned fins;
    sent = 0;
    fork
      begin
        foreach (l[i]) send(l[i]);
        sent = 1;
      end
    join_none
    t0     = env.vif.cyc;
    t_last = t0;
    prev   = l.size();
    left   = pending(l);
    while (((left != 0) || !sent) && (env.vif.cyc - t_last < GAP)) begin
      @(posedge env.vif.clk);
      left = pending(l);
      if (left != prev) begin
        prev   = left;
        t_last = env.vif.cyc;
      end
    end
    $display("RESERVE %0d of %0d %s in %0d cycles, none released (model: %0d live)",
             l.size() - left, l.size(), what, env.vif.cyc - t0, env.sb.mc_live.size());
    ok = (left == 0) && sent;
    if (!ok) begin
      read_adm(live, relq, fins);
      error($sformatf(
            "the join waits: %0d of %0d %s, none for %0d cycles; TBL_BM_ADM: %0d live, %0d %s",
            l.size() - left,
            l.size(),
            what,
            GAP,
            live,
            relq,
            "release-queue entries"
            ));
      release_held();
      while (!sent) @(posedge env.vif.clk);
    end
  endtask

  // The locked queue's copies are read; every frame is released at its last dereference.
  task release_held();
    int unsigned live;
    int unsigned relq;
    int unsigned fins;
    longint      t0;
    env.sched.lock[hold_q] = 0;
    env.sched.deq_pct      = 100;
    env.disp.idle_pct      = 0;
    t0                     = env.vif.cyc;
    while ((env.sb.mc_live.size() != 0) && (env.vif.cyc - t0 < 200000)) begin
      read_adm(live, relq, fins);
      n_relq_reads++;
      if (relq > max_relq) max_relq = relq;
    end
    $display("RESERVE copies released in %0d cycles, at most %0d release-queue entries %s",
             env.vif.cyc - t0, max_relq, $sformatf("in %0d TBL_BM_ADM reads", n_relq_reads));
    env.disp.idle_pct = 10;
    env.sched.deq_pct = 50;
    env.drv.gap_pct   = 10;
  endtask

  task read_adm(output int unsigned live, output int unsigned relq, output int unsigned fins);
    ita_bmqm_ta_item it;
    it = new(TBL_BM_ADM, 0);
    env.ta_access(it);
    if (it.err) error("TBL_BM_ADM read answered err");
    live = it.rdata[63:48];
    relq = it.rdata[79:64];
    fins = it.rdata[95:80];
  endtask

  task body();
    ita_bmqm_frame mcf  [$];
    ita_bmqm_frame ucf  [$];
    ita_bmqm_frame f;
    longint        t0;
    int unsigned   live;
    int unsigned   relq;
    int unsigned   fins;
    int            q;
    bit            ok;
    int unsigned   nqt;
    env.drv.gap_pct        = 0;
    env.sched.deq_pct      = 60;
    hold_q                 = $urandom_range(0, env.tq - env.nq - 1);  // a MAC port's queue
    env.sched.lock[hold_q] = 1;
    $display("RESERVE %0d multicast frames, unicast copies to queue %0d (locked), %0d %s", live_n,
             hold_q, uc_n, "unicast frames behind them");
    // Live multicast frames of one or two cells, a copy to the locked queue and one to the CPU
    // port.
    for (int unsigned i = 0; i < live_n; i++) begin
      f = new_frame($urandom_range(60, 2 * CELL_B), 1);
      set_forward(f, hold_q);
      f.desc.copy_cpu = 1'b1;
      f.desc.mirror   = 1'b0;
      f.desc_delay    = $urandom_range(0, 20);
      mcf.push_back(f);
    end
    phase(mcf, "multicast frames handed to the replicator", ok);
    if (!ok) return;
    // Short unicast frames behind them, to every queue but the locked one.
    for (int unsigned i = 0; i < uc_n; i++) begin
      f = new_frame($urandom_range(60, 8 * CELL_B), 1);
      do q = rand_queue(); while (q == hold_q);
      set_forward(f, q);
      ucf.push_back(f);
    end
    phase(ucf, "unicast frames behind them with their outcome", ok);
    if (!ok) return;
    foreach (ucf[i]) begin
      if (ucf[i].t_adm - ucf[i].t_last > uc_wait_max) uc_wait_max = ucf[i].t_adm - ucf[i].t_last;
    end
    n_mc_ok = live_n;
    n_uc_ok = uc_n;
    $display("RESERVE longest wait of a unicast frame behind them, last word to outcome: %0d %s",
             uc_wait_max, "cycles");
    // Everything else idle: only the locked queue's copies hold frames (the CPU port's copies
    // are still being dequeued and read, one port of the dispatcher model at its rate).
    t0 = env.vif.cyc;
    while (!others_idle() && (env.vif.cyc - t0 < 20 * longint'(live_n) + 20000)) begin
      @(posedge env.vif.clk);
    end
    if (!others_idle()) error("frames other than the locked queue's copies still in flight");
    env.wait_cycles(40);
    read_adm(live, relq, fins);
    adm_live = live;
    $display("RESERVE TBL_BM_ADM live multicast frames %0d, release queue %0d, finals %0d; %s %0d",
             live, relq, fins, "model: frames handed over and not released", env.sb.mc_live.size());
    if ((int'(live) != env.sb.mc_live.size()) || (relq != 0) || (fins != 0)) begin
      error("TBL_BM_ADM reference state differs from the model");
    end
    // A sample of the live frames' cells through table access, against the frames as sent.
    for (int i = 0; i < 16; i++) begin
      f = mcf[$urandom_range(0, mcf.size()-1)];
      check_frame_cells(f, f.mc_head, nqt);
      n_cells_chk += nqt;
    end
    release_held();
  endtask

  virtual function void check_goals();
    require(n_mc_ok == live_n && adm_live == live_n, $sformatf(
            "%0d multicast frames live at once (TBL_BM_ADM)", live_n));
    require(n_uc_ok == uc_n && uc_n > 0, "unicast frames behind the live multicast frames");
    require(n_cells_chk > 0, "live frames' cells read through TBL_BM_CELL");
    require(env.sb.n_copy_read == env.disp.n_deref && env.sb.n_copy_read >= 2 * live_n,
            "every copy read to its end with one dereference");
  endfunction
endclass : ita_bmqm_test_reserve
