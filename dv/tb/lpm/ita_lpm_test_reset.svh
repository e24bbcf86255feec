// ita_lpm_test_reset: reset under traffic. A route set is loaded; then, several times, lookups
// run at one per cycle and a node write to level 0 (which waits for a slot under that traffic)
// is left outstanding when the reset comes (1 to 5 cycles). After the reset: no result and no
// table-access answer of the lost lookups and access, o_init_done exactly after the init
// sweep's length, every lookup a miss (roots invalid), status write count 0 and drained, the
// roots and the previously written entries read zero; then the set is loaded again and every
// prefix's boundary keys are checked.
class ita_lpm_test_reset extends ita_lpm_test_base;
  function new(ita_lpm_env e);
    super.new(e);
  endfunction

  task run();
    int unsigned  resets = 3;
    ita_lpm_model m;
    void'($value$plusargs("resets=%d", resets));
    start();
    make_blocks();
    m = new();
    m.add(0, 0, 0, rnd_nh());
    m.add(1, 0, 0, rnd_nh());
    add_n(m, 0, 16, 1, 32, 30);
    add_n(m, 1, 8, 1, 64, 30);
    add_n(m, 2, 4, 20, 20, 100);
    load(m);
    boundary_lookups();
    for (int i = 0; i < int'(resets); i++) begin
      ita_lpm_node nodes[$];
      bit [127:0] r;
      bit d;
      int hw;
      foreach (env.prog.cur[k]) nodes.push_back(env.prog.cur[k]);
      env.ticks($urandom_range(50, 300));
      hw = env.prog.alloc(0);
      if (hw >= 0) begin
        env.req_next = '0;
        env.req_next.vld = 1;
        env.req_next.tag = env.tag + 1;
        env.req_next.wr = 1;
        env.req_next.table_id = TBL_LPM_NODE;
        env.req_next.index = ita_lpm_prog::node_idx(0, hw, 3);
        env.req_next.wdata[E_NHVLD_BIT] = 1;
        env.req_now = 1;
        env.ticks(2);
      end
      env.reset($urandom_range(1, 5));
      env.wait_init();
      if (env.init_rise - env.rst_release != longint'(init_cycles()))
        env.err($sformatf(
                "o_init_done %0d cycles after reset (chapter: %0d)",
                env.init_rise - env.rst_release,
                init_cycles()
                ));
      env.ticks(600);  // random keys, all misses
      env.read_status(d);
      if (!d) env.err("status not drained after reset");
      for (int f = 0; f < 3; f++) begin
        env.rd(8'h21, 20'(f), r);
        if (r != '0) env.err($sformatf("root %0d reads %h after reset", f, r));
      end
      for (int j = 0; j < 20 && nodes.size() > 0; j++) begin
        ita_lpm_node nd = nodes[$urandom_range(0, nodes.size()-1)];
        int unsigned c = $urandom_range(0, 255);
        env.rd(8'h20, ita_lpm_prog::node_idx(nd.lvl, nd.hw, c), r);
        if (r != '0)
          env.err($sformatf("node %0d.%0d entry %0d reads %h after reset", nd.lvl, nd.hw, c, r));
      end
      load(m);
      boundary_lookups();
    end
    $display("MEASURE lpm_resets_under_traffic = %0d resets", resets);
    stop();
  endtask
endclass : ita_lpm_test_reset
