// ita_lpm_test_update: route changes on the full route set under one lookup per cycle. Each
// change (a prefix added, removed, its next hop changed, the default route changed, an MPLS
// label changed) is planned by the route programmer: new nodes built in unused nodes, then one
// commit write (in place, a copied node linked by its parent entry, or a root write). Keys at
// the changed prefix's boundaries are looked up around the commit; every lookup's answer must
// be the old set's or the new one's, the new one's for a key after the commit's service cycle.
// The drain status is read after each commit and the nodes made unreachable are reused only
// after it reads drained.
class ita_lpm_test_update extends ita_lpm_test_base;
  function new(ita_lpm_env e);
    super.new(e);
  endfunction

  task run();
    ita_lpm_model m;
    int unsigned updates = 40;
    int unsigned n_mode[string];
    int unsigned skipped = 0;
    void'($value$plusargs("updates=%d", updates));
    start();
    m = route_mix(1);
    load(m);
    measure_set("loaded");
    for (int u = 0; u < int'(updates); u++) begin
      ita_lpm_model nm = env.cur_m.copy();
      bit [72:0] focus[$];
      bit [72:0] rk;
      int unsigned f;
      int unsigned op = $urandom_range(0, 5);
      if (op == 0 || op == 5) begin
        // add a prefix (lengths of the route mix, in its blocks)
        int unsigned len;
        bit [63:0] p;
        f   = $urandom_range(0, 1);
        len = (f == 0) ? $urandom_range(1, 32) : $urandom_range(1, 64);
        if (op == 5) len = $urandom_range(1, 7);  // expands into several level-0 entries
        p = rnd_prefix(f, len);
        nm.add(f, len, p, rnd_nh());
        rk = ita_lpm_model::rkey(f, len, p);
      end else begin
        rk = env.rlist[$urandom_range(0, env.rlist.size()-1)];
        f  = rk[72:71];
        if (op == 4) begin
          rk = ita_lpm_model::rkey(f, 0, 0);
          while (f == 2 && (rk[72:71] != 2 || rk[70:64] != 20))
          rk = env.rlist[$urandom_range(0, env.rlist.size()-1)];
        end
        if (op == 1) nm.routes.delete(rk);
        else begin
          int unsigned nh = rnd_nh();
          if (nm.routes.exists(rk) && nh == nm.routes[rk]) nh = (nh + 1) % env.nhops;
          nm.routes[rk] = nh;
        end
      end
      focus.push_back(rk);
      if (!env.prog.plan(nm, f, $urandom_range(0, 1))) begin
        skipped++;
        continue;
      end
      if (!n_mode.exists(env.prog.mode)) n_mode[env.prog.mode] = 0;
      n_mode[env.prog.mode]++;
      $display("update %0d at cycle %0d: op %0d family %0d /%0d %h, commit %s, %0d writes", u,
               env.n, op, f, rk[70:64], rk[63:0], env.prog.mode, env.prog.w_tbl.size());
      env.execute(nm, focus);
      env.ticks($urandom_range(5, 60));
    end
    foreach (n_mode[s]) $display("MEASURE lpm_commits_%s = %0d commits", s, n_mode[s]);
    $display("MEASURE lpm_updates_skipped_no_node = %0d updates", skipped);
    if (env.n_window_old + env.n_window_new == 0)
      env.err("no lookup in a commit window had distinct old and new answers");
    measure_set("final");
    boundary_lookups();
    readback(200);
    stop();
  endtask
endclass : ita_lpm_test_update
