// ita_bmqm_test_sameq: enqueue and dequeue of one queue in one cycle, forced for each number
// of packets the queue holds before (0: the bypass, 1: a one-packet queue, of one cell or
// more, 2, 3 and more), then back-to-back dequeues of that queue; and runs of frames to one
// queue each dequeued in its enqueue cycle. Light random traffic to other queues runs beside.
class ita_bmqm_test_sameq extends ita_bmqm_test_base;
  bit          bg_run         = 0;
  bit          bg_busy        = 0;
  int          targets   [$];
  int unsigned n_checked [4];
  int unsigned n_one_cell     = 0;  // one-packet one-cell queue hit in the enqueue cycle

  function new(ita_bmqm_env env, int unsigned n_frames);
    super.new("sameq", env, n_frames);
    lat_byp = 1;
    foreach (n_checked[i]) n_checked[i] = 0;
  endfunction

  function int other_queue();
    int q;
    do q = $urandom_range(0, env.tq - 1); while (q inside {targets});
    return q;
  endfunction

  task background();
    bg_busy = 1;
    while (bg_run) begin
      ita_bmqm_frame f;
      f = new_frame();
      set_forward(f, other_queue());
      if ($urandom_range(0, 99) < 10) set_drop(f);
      send(f);
      env.wait_cycles($urandom_range(0, 60));
    end
    bg_busy = 0;
  endtask

  function ita_bmqm_frame frame_to(int q, bit one_cell);
    ita_bmqm_frame f;
    f = new_frame(one_cell ? $urandom_range(60, CELL_B) : -1, 1);
    set_forward(f, q);
    f.desc_delay = $urandom_range(0, 20);
    return f;
  endfunction

  task wait_until_avail(int q, int n);
    longint t0;
    t0 = env.vif.cyc;
    while (env.sched.avail[q] != n || env.sb.mq[q].size() != n) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > 200000) begin
        error($sformatf("queue %0d never held %0d packets", q, n));
        return;
      end
    end
  endtask

  // Queue q holds n packets; the next enqueue to it is dequeued in its own cycle.
  task one_case(int q, int n, bit one_cell);
    ita_bmqm_frame held[$];
    ita_bmqm_frame f;
    longint        t0;
    env.sched.lock[q] = 1;
    for (int i = 0; i < n; i++) begin
      f = frame_to(q, one_cell);
      held.push_back(f);
      send(f);
    end
    wait_until_avail(q, n);
    env.sched.force_q = q;
    f = frame_to(q, one_cell);
    send(f);
    t0 = env.vif.cyc;
    while (f.t_adm < 0 || ((n == 0) ? f.t_rsp : held[0].t_rsp) < 0) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > 200000) begin
        error($sformatf("forced case %0d on queue %0d did not complete", n, q));
        break;
      end
    end
    env.sched.force_q = -1;
    // The dequeue of the enqueue cycle returns the head: the new frame only when q was empty.
    if (n == 0) begin
      if (f.t_deq != f.t_adm) error("bypass: the new frame was not dequeued in its cycle");
    end else if (held[0].t_deq != f.t_adm) begin
      error($sformatf("%0d packets: the head was not dequeued in the enqueue cycle", n));
    end
    n_checked[(n>3)?3 : n]++;
    if (n == 1 && one_cell) n_one_cell++;
    // Back-to-back dequeues of the rest.
    env.sched.burst_q = q;
    wait_until_avail(q, 0);
    env.sched.burst_q = -1;
    env.sched.lock[q] = 0;
  endtask

  task body();
    int counts[$] = '{0, 1, 2, 3, 4, 6};
    env.sched.slots = 64;
    for (int i = 0; i < 4; i++) targets.push_back($urandom_range(0, env.tq - 1));
    bg_run = 1;
    fork
      background();
    join_none
    for (int rep = 0; rep < int'(n_frames); rep++) begin
      foreach (counts[i])
      one_case(targets[$urandom_range(0, targets.size()-1)], counts[i], rep % 2 == 0);
    end
    // Runs of frames to one queue, each dequeued in its enqueue cycle.
    for (int rep = 0; rep < 4; rep++) begin
      int q;
      ita_bmqm_frame f;
      q = targets[rep];
      env.sched.lock[q] = 1;
      wait_until_avail(q, 0);
      env.sched.force_q = q;
      env.drv.gap_pct   = 0;
      for (int i = 0; i < 40; i++) begin
        f = frame_to(q, $urandom_range(0, 1));
        send(f);
      end
      while (f.t_rsp < 0) @(posedge env.vif.clk);
      env.sched.force_q = -1;
      wait_until_avail(q, 0);
      env.sched.lock[q] = 0;
      env.drv.gap_pct   = 10;
    end
    bg_run = 0;
    while (bg_busy) @(posedge env.vif.clk);
    wait_admitted();
  endtask

  virtual function void check_goals();
    for (int i = 0; i < 4; i++) begin
      require(n_checked[i] >= n_frames && env.sched.same_case[i] >= n_frames, {
              "forced same-cycle enqueue and dequeue with ",
              $sformatf("%0d", i),
              (i == 3) ? " or more" : "",
              " packets queued"
              });
    end
    require(n_one_cell > 0, "same-cycle enqueue and dequeue on a one-cell queue");
    require(env.sb.byp_n >= n_frames, "bypass latency measured");
    require(env.sched.n_b2b > 0, "back-to-back dequeues of one queue");
  endfunction
endclass : ita_bmqm_test_sameq
