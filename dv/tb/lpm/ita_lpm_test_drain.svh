// ita_lpm_test_drain: the drain status and its interrupt event. A small route set is loaded;
// then 30 bursts of one to four writes (root commits of a default route's next hop, building
// writes to unused nodes) with random gaps of 0 to 14 cycles, each burst followed by status
// reads until drained. Directed cases: a second root write served 10 to 13 cycles after the
// first; a level-0 node write left waiting for its slot past the drain count. The environment
// checks every o_irq_drained pulse against the executed writes (not before 11 cycles after the
// last write, by 12 when no other write follows, none while a write waits, one per return to
// drained) and every status read's drained bit and write count. Lookups run at one per cycle
// throughout, so a pulse before the last lookup that could see the old entry has left shows.
class ita_lpm_test_drain extends ita_lpm_test_base;
  function new(ita_lpm_env e);
    super.new(e);
  endfunction

  // One root write (default-route next hop of family f) committed with its old/new window,
  // the request driven in the cycle after the call.
  task root_nh_commit(int unsigned f);
    ita_lpm_model nm = env.cur_m.copy();
    nm.add(f, 0, 0, (env.cur_m.routes[ita_lpm_model::rkey(f, 0, 0)] + 1) % env.nhops);
    void'(env.prog.plan(nm, f, 0));
    env.pend_m = nm;
    env.gen++;
    env.commit_s[env.gen] = -1;
    env.wr(env.prog.w_tbl[$], env.prog.w_idx[$], env.prog.w_data[$]);
    env.commit_s[env.gen] = env.rsp_c - 2;
    env.cur_m = nm;
    env.pend_m = null;
    env.refresh_rlist();
  endtask

  task run();
    ita_lpm_model m;
    longint irq0;
    int bursts = 0;
    start();
    make_blocks();
    m = new();
    m.add(0, 0, 0, rnd_nh());
    m.add(1, 0, 0, rnd_nh());
    add_n(m, 0, 12, 1, 32, 30);
    add_n(m, 1, 6, 1, 64, 30);
    add_n(m, 2, 4, 20, 20, 100);
    load(m);
    irq0 = env.n_irq;
    for (int b = 0; b < 30; b++) begin
      int nw = $urandom_range(1, 4);
      for (int i = 0; i < nw; i++) begin
        int unsigned kind = $urandom_range(0, 2);
        if (kind == 0) begin
          // commit: a new default route next hop for IPv4 or IPv6 (one root write)
          ita_lpm_model nm = env.cur_m.copy();
          bit [72:0] focus[$];
          int unsigned f = $urandom_range(0, 1);
          nm.add(f, 0, 0, (env.cur_m.routes[ita_lpm_model::rkey(f, 0, 0)] + 1) % env.nhops);
          focus.push_back(ita_lpm_model::rkey(f, 0, 0));
          void'(env.prog.plan(nm, f, 0));
          // execute without its own drained wait: the burst's wait follows
          for (int w = 0; w < env.prog.w_tbl.size() - 1; w++)
          env.wr(env.prog.w_tbl[w], env.prog.w_idx[w], env.prog.w_data[w]);
          env.pend_m = nm;
          env.gen++;
          env.commit_s[env.gen] = -1;
          env.ticks(LATENCY + 1);
          env.wr(env.prog.w_tbl[$], env.prog.w_idx[$], env.prog.w_data[$]);
          env.commit_s[env.gen] = env.rsp_c - 2;
          env.cur_m = nm;
          env.pend_m = null;
          env.refresh_rlist();
        end else begin
          // building write to an unused node (no root reaches it): no answer may change
          int unsigned l = $urandom_range(0, N_LEVELS - 1);
          int hw = env.prog.alloc(l);
          bit [127:0] d = '0;
          if (hw < 0) continue;
          d[E_NHOP_LSB+:12] = 12'(rnd_nh());
          d[E_NHVLD_BIT] = 1;
          env.wr(8'h20, ita_lpm_prog::node_idx(l, hw, $urandom_range(0, 255)), d);
          env.prog.dirty[int'(l)*1024+hw] = 1;
          env.prog.used.delete(int'(l) * 1024 + hw);
        end
        env.ticks($urandom_range(0, 14));
      end
      env.wait_drained();
      env.prog.release_held();
      env.ticks($urandom_range(0, 20));
      bursts++;
    end
    // Directed: a second root write served 10 to 13 cycles after the first one (the drain's
    // edge: the pulse of the first write may not come in or after the second's service cycle
    // before 11 cycles have passed since it).
    for (int g = 10; g <= 13; g++) begin
      repeat (2) begin
        longint s;
        root_nh_commit(0);
        s = env.rsp_c - 2;
        while (env.n < s + g - 2) env.tick();
        root_nh_commit(0);
        env.wait_drained();
        env.ticks(20);
        bursts++;
      end
    end
    // Directed: a root commit, then at once a building write to an unused level-0 node, which
    // waits for a slot (every lookup of families 0 to 2 reads level 0) past the drain count.
    repeat (4) begin
      int hw;
      bit [127:0] d = '0;
      root_nh_commit(1);
      hw = env.prog.alloc(0);
      if (hw < 0) begin
        env.err("no unused level-0 node for the pending-write case");
        break;
      end
      d[E_NHVLD_BIT] = 1;
      env.wr(8'h20, ita_lpm_prog::node_idx(0, hw, $urandom_range(0, 255)), d);
      env.prog.dirty[hw] = 1;
      env.prog.used.delete(hw);
      env.wait_drained();
      env.ticks(20);
      bursts++;
    end
    env.ticks(20);
    if (env.n_irq - irq0 < bursts)
      env.err($sformatf("%0d drained pulses for %0d write bursts", env.n_irq - irq0, bursts));
    stop();
  endtask
endclass : ita_lpm_test_drain
