// ita_lpm_test_stall: node accesses under one IPv6 lookup per cycle whose keys lie inside
// prefixes longer than /56, so that every lookup reads all eight levels and no slot is idle:
// a node access can only be served by the claim (o_ta_stall after the claim wait, honoured by
// the driver as the top's result hold: no key in that cycle). Reads of written entries are
// compared with the programmer's image, writes go to unused nodes (building, no answer may
// change). The environment checks the claim's bound per level, that a stall pulse is one cycle
// long and comes only for a node access that waited the claim wait, and every lookup.
class ita_lpm_test_stall extends ita_lpm_test_base;
  function new(ita_lpm_env e);
    super.new(e);
  endfunction

  task run();
    ita_lpm_model m;
    int unsigned writes = 60;
    ita_lpm_node nodes[$];
    longint st0;
    void'($value$plusargs("writes=%d", writes));
    start();
    make_blocks();
    m = new();
    m.add(1, 0, 0, rnd_nh());
    add_n(m, 1, 8, 57, 64, 50);
    add_n(m, 1, 4, 1, 56, 0);
    add_n(m, 0, 6, 1, 32, 30);
    load(m);
    foreach (env.prog.cur[k]) nodes.push_back(env.prog.cur[k]);
    env.key_mode = 1;
    env.ticks(20);
    st0 = env.n_stall;
    for (int i = 0; i < int'(writes); i++) begin
      int unsigned l = i % N_LEVELS;
      if (i % 2 == 0) begin
        int hw = env.prog.alloc(l);
        bit [127:0] d = '0;
        if (hw >= 0) begin
          d[E_NHOP_LSB+:12] = 12'(rnd_nh());
          d[E_NHVLD_BIT] = 1;
          env.wr(8'h20, ita_lpm_prog::node_idx(l, hw, $urandom_range(0, 255)), d);
          env.prog.dirty[int'(l)*1024+hw] = 1;
          env.prog.used.delete(int'(l) * 1024 + hw);
        end
      end else begin
        bit [127:0] r;
        ita_lpm_node nd;
        int unsigned c = $urandom_range(0, 255);
        nd = nodes[$urandom_range(0, nodes.size()-1)];
        foreach (nodes[j]) if (nodes[j].lvl == l && nodes[j].fam == 1) nd = nodes[j];
        env.rd(8'h20, ita_lpm_prog::node_idx(nd.lvl, nd.hw, c), r);
        if (r != nd.word(c))
          env.err($sformatf(
                  "node %0d.%0d entry %0d reads %h, written %h", nd.lvl, nd.hw, c, r, nd.word(c)));
      end
    end
    if (env.n_stall == st0) env.err("no o_ta_stall while every slot was taken by lookups");
    env.key_mode = 0;
    stop();
  endtask
endclass : ita_lpm_test_stall
