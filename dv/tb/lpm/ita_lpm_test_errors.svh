// ita_lpm_test_errors: table-access errors of the chapter's list, under one lookup per cycle on
// a loaded route set: a node index at or above its level's pool (every level, read and write),
// a root index above 2, a status index above 8, a status write, a next hop at or above the
// configuration's next-hop count (Lab-min only: 4,096 next hops fill the 12-bit field), a
// child pointer at or above the next level's pool (nodes and roots), a child at level 7. Each
// must answer err = 1 and write nothing: the lookups keep the old answers, the status write
// count does not move, no drained pulse follows, the entry reads back as before. Requests to
// tables the engine does not own get no answer. Unwritten entries read zero (init sweep).
class ita_lpm_test_errors extends ita_lpm_test_base;
  function new(ita_lpm_env e);
    super.new(e);
  endfunction

  function bit [127:0] entry(bit nv, int unsigned nh, bit cv, int unsigned ch);
    bit [127:0] d = '0;
    d[E_NHOP_LSB+:12] = nh[11:0];
    d[E_NHVLD_BIT] = nv;
    d[E_CHILD_LSB+:9] = ch[8:0];
    d[E_CVLD_BIT] = cv;
    return d;
  endfunction

  task run();
    ita_lpm_model m;
    bit [127:0] r;
    bit d;
    int hw;
    int unsigned n_cases = 0;
    start();
    make_blocks();
    m = new();
    m.add(0, 0, 0, rnd_nh());
    add_n(m, 0, 10, 1, 32, 30);
    add_n(m, 1, 6, 1, 64, 30);
    add_n(m, 2, 3, 20, 20, 100);
    load(m);
    for (int l = 0; l < N_LEVELS; l++) begin
      int unsigned nk = env.prog.n_nodes[l];
      if (nk < 512) begin
        env.wr(8'h20, ita_lpm_prog::node_idx(l, nk, 5), entry(1, 1, 0, 0), 1);
        env.rd(8'h20, ita_lpm_prog::node_idx(l, nk, 5), r, 1);
        env.wr(8'h20, ita_lpm_prog::node_idx(l, 511, 255), entry(1, 1, 0, 0), 1);
        n_cases += 3;
      end
      // an unused node reads zero after the init sweep
      hw = env.prog.alloc(l);
      if (hw >= 0) begin
        env.rd(8'h20, ita_lpm_prog::node_idx(l, hw, $urandom_range(0, 255)), r);
        if (r != '0) env.err($sformatf("unwritten entry of node %0d.%0d reads %h", l, hw, r));
        if (l < N_LEVELS - 1) begin
          // a child pointer at or above the next level's pool
          env.wr(8'h20, ita_lpm_prog::node_idx(l, hw, 7), entry(0, 0, 1, env.prog.n_nodes[l+1]), 1);
          n_cases++;
        end else begin
          env.wr(8'h20, ita_lpm_prog::node_idx(l, hw, 7), entry(0, 0, 1, 0), 1);
          n_cases++;
        end
        if (!env.is_edge) begin
          env.wr(8'h20, ita_lpm_prog::node_idx(l, hw, 9), entry(1, env.nhops, 0, 0), 1);
          n_cases++;
        end
        env.rd(8'h20, ita_lpm_prog::node_idx(l, hw, 7), r);
        if (r != '0) env.err($sformatf("refused write changed node %0d.%0d entry 7: %h", l, hw, r));
        env.prog.used.delete(int'(l) * 1024 + hw);
      end
    end
    env.wr(8'h21, 20'd3, entry(1, 1, 0, 0), 1);
    env.rd(8'h21, 20'd3, r, 1);
    env.wr(8'h21, 20'd2, entry(0, 0, 1, env.prog.n_nodes[0]), 1);
    if (!env.is_edge) begin
      env.wr(8'h21, 20'd0, entry(1, env.nhops, 0, 0), 1);
      n_cases++;
    end else begin
      $display("NOTE: next hop at or above the next-hop count not testable in Edge-switch: ",
               "4,096 next hops fill the 12-bit field");
    end
    env.rd(8'h22, 20'd9, r, 1);
    env.wr(8'h22, 20'd0, '0, 1);
    env.wr(8'h22, 20'd1, '0, 1);
    n_cases += 6;
    readback(40);
    env.read_status(d);
    // tables the engine does not own: no answer (the bus is ORed at the top)
    probe_foreign(8'h14);
    probe_foreign(8'h34);
    probe_foreign(8'h23);
    $display("MEASURE lpm_refused_access_cases = %0d accesses", n_cases);
    boundary_lookups();
    stop();
  endtask

  // A request to another table: any answer within 40 cycles is an error (environment).
  task probe_foreign(bit [7:0] tbl);
    env.req_next = '0;
    env.req_next.vld = 1;
    env.req_next.tag = 16'hbeef;
    env.req_next.table_id = table_id_e'(tbl);
    env.req_next.index = 0;
    env.req_now = 1;
    env.ticks(40);
  endtask
endclass : ita_lpm_test_errors
