// ita_lpm_test_base: common steps of the LPM tests: reset and init sweep, route sets drawn by
// the chapter's route mix (lengths per level range, prefixes clustered in the blocks of the
// chapter's blocks-per-level table, nested prefixes, /0, host routes, /64, MPLS labels in one
// label block), loading them through the route programmer, boundary lookups.
class ita_lpm_test_base;
  ita_lpm_env env;
  // blocks per family and level: first 8 * level key bits
  bit [63:0] blk[3][N_LEVELS][$];

  function new(ita_lpm_env e);
    env = e;
  endfunction

  virtual task run();
  endtask

  task start();
    env.reset(4);
    env.wait_init();
    if (env.init_rise - env.rst_release != longint'(init_cycles()))
      env.err($sformatf(
              "o_init_done %0d cycles after reset (chapter: max N_k * 256 = %0d)",
              env.init_rise - env.rst_release,
              init_cycles()
              ));
    $display("MEASURE lpm_init_sweep = %0d cycles", env.init_rise - env.rst_release);
    env.lkp_on = 1;
  endtask

  task stop();
    env.lkp_on = 0;
    env.ticks(LATENCY + 16);
  endtask

  function int unsigned init_cycles();
    int unsigned m = 0;
    foreach (env.prog.n_nodes[k]) if (env.prog.n_nodes[k] > m) m = env.prog.n_nodes[k];
    return m * N_ENTRIES;
  endfunction

  // Blocks of the route mix: level-k blocks extend level-(k-1) blocks by 8 random bits.
  function void make_blocks();
    int unsigned p4 = env.p4;
    int unsigned p6 = env.p6;
    int unsigned nb[3][N_LEVELS];
    foreach (nb[f, k]) nb[f][k] = 0;
    nb[0][1] = ita_lpm_prog::mx(1, p4 / 256);
    nb[0][2] = ita_lpm_prog::mx(2, p4 / 64);
    nb[0][3] = ita_lpm_prog::mx(2, p4 / 32);
    nb[1][1] = ita_lpm_prog::mx(1, p6 / 256);
    nb[1][2] = ita_lpm_prog::mx(1, p6 / 256);
    nb[1][3] = ita_lpm_prog::mx(1, p6 / 128);
    nb[1][4] = ita_lpm_prog::mx(1, p6 / 128);
    nb[1][5] = ita_lpm_prog::mx(1, p6 / 32);
    nb[1][6] = ita_lpm_prog::mx(2, p6 / 16);
    nb[1][7] = ita_lpm_prog::mx(2, p6 / 16);
    nb[2][1] = 1;
    nb[2][2] = ita_lpm_prog::mx(1, p6 / 256);
    for (int f = 0; f < 3; f++) begin
      for (int k = 0; k < N_LEVELS; k++) blk[f][k].delete();
      blk[f][0].push_back(64'd0);
      for (int k = 1; k < N_LEVELS; k++) begin
        int guard = 0;
        while (blk[f][k].size() < nb[f][k] &&
        guard++
        < 100000) begin
          bit [63:0] b;
          bit dup = 0;
          b = blk[f][k-1][$urandom_range(0, blk[f][k-1].size()-1)];
          if (f == 2 && k == 2) b = b | (64'($urandom_range(0, 255)) << (56 - 8 * (k - 1)));
          else b = b | (64'($urandom_range(0, 255)) << (56 - 8 * (k - 1)));
          foreach (blk[f][k][i]) if (blk[f][k][i] == b) dup = 1;
          if (!dup) blk[f][k].push_back(b);
        end
      end
    end
  endfunction

  function int unsigned rnd_nh();
    return $urandom_range(0, env.nhops - 1);
  endfunction

  // One prefix of length len inside a block of its level; a length at a level's last bit is,
  // one time in three, a block of the next level itself (a prefix that nests the longer ones).
  function bit [63:0] rnd_prefix(int unsigned f, int unsigned len);
    int unsigned k = (len - 1) / 8;
    bit [63:0] p;
    if (len % 8 == 0 && len / 8 < N_LEVELS && blk[f][len/8].size() > 0 && $urandom_range(0, 2) == 0)
      return blk[f][len/8][$urandom_range(0, blk[f][len/8].size()-1)];
    p = blk[f][k][$urandom_range(0, blk[f][k].size()-1)];
    p = p | ({$urandom, $urandom} & ~ita_lpm_model::mask(8 * k));
    return p & ita_lpm_model::mask(len);
  endfunction

  function void add_n(ita_lpm_model m, int unsigned f, int unsigned n, int unsigned lo,
                      int unsigned hi, int unsigned full_pct);
    int guard = 0;
    int unsigned got = 0;
    while (got < n &&
    guard++
    < 200000) begin
      int unsigned len = ($urandom_range(0, 99) < full_pct) ? hi : $urandom_range(lo, hi);
      bit [63:0] p = rnd_prefix(f, len);
      if (!m.has(f, len, p)) begin
        m.add(f, len, p, rnd_nh());
        got++;
      end
    end
    if (got < n)
      env.err($sformatf("route set: only %0d of %0d prefixes /%0d-/%0d", got, n, lo, hi));
  endfunction

  // The chapter's route mix (IPv4, IPv6 tables and the MPLS label count), filled to capacity.
  function ita_lpm_model route_mix(bit with_default = 1);
    ita_lpm_model m = new();
    bit e = env.is_edge;
    int unsigned p6 = env.p6;
    make_blocks();
    if (with_default) begin
      m.add(0, 0, 0, rnd_nh());
      m.add(1, 0, 0, rnd_nh());
    end
    add_n(m, 0, e ? 127 : 3, 1, 16, 20);
    add_n(m, 0, e ? 3072 : 20, 17, 24, 25);
    add_n(m, 0, e ? 896 : 8, 25, 32, 50);  // half of them host routes
    add_n(m, 1, e ? 31 : 1, 1, 32, 20);
    add_n(m, 1, e ? 512 : 3, 33, 48, 25);
    add_n(m, 1, e ? 480 : 3, 49, 64, 50);  // half of them /64
    add_n(m, 2, 16 * ita_lpm_prog::mx(1, p6 / 256), 20, 20, 100);
    return m;
  endfunction

  task load(ita_lpm_model m);
    for (int f = 0; f < 3; f++) env.load_family(m, f);
  endtask

  function void measure_set(string tag);
    $display("MEASURE lpm_%s_prefixes_ipv4 = %0d prefixes", tag, env.cur_m.count(0));
    $display("MEASURE lpm_%s_prefixes_ipv6 = %0d prefixes", tag, env.cur_m.count(1));
    $display("MEASURE lpm_%s_labels_mpls = %0d prefixes", tag, env.cur_m.count(2));
    for (int k = 0; k < N_LEVELS; k++)
    $display(
        "MEASURE lpm_%s_nodes_level%0d = %0d nodes (pool %0d)",
        tag,
        k,
        env.prog.nodes_in_use(
            k
        ),
        env.prog.n_nodes[k]
    );
  endfunction

  // Every route's boundary keys, shuffled, then run until they are all looked up.
  task boundary_lookups();
    bit [72:0] rl[$];
    foreach (env.cur_m.routes[k]) rl.push_back(k);
    rl.shuffle();
    foreach (rl[i]) env.push_bounds(rl[i]);
    while (env.kq_key.size() > 0) env.tick();
  endtask

  // Table-access reads of written entries against the programmer's image.
  task readback(int unsigned n_reads);
    bit [127:0] r;
    ita_lpm_node nodes[$];
    foreach (env.prog.cur[k]) nodes.push_back(env.prog.cur[k]);
    for (int f = 0; f < 3; f++) begin
      bit [127:0] exp;
      env.rd(8'h21, 20'(f), r);
      exp = env.prog.root_word(
          f,
          env.prog.root_nv[f],
          env.prog.root_nh[f],
          env.prog.cur.exists(
              ita_lpm_prog::nkey(f, 0, 0)
          ),
          env.prog.cur.exists(
              ita_lpm_prog::nkey(f, 0, 0)
          ) ? env.prog.cur[ita_lpm_prog::nkey(
              f, 0, 0)].hw : 0
      );
      if (r != exp) env.err($sformatf("root %0d reads %h, written %h", f, r, exp));
    end
    if (nodes.size() == 0) return;
    repeat (n_reads) begin
      ita_lpm_node nd = nodes[$urandom_range(0, nodes.size()-1)];
      int unsigned c = $urandom_range(0, 255);
      env.rd(8'h20, ita_lpm_prog::node_idx(nd.lvl, nd.hw, c), r);
      if (r != nd.word(c))
        env.err($sformatf(
                "node %0d.%0d entry %0d reads %h, written %h", nd.lvl, nd.hw, c, r, nd.word(c)));
    end
  endtask
endclass : ita_lpm_test_base
