// ita_lpm_env: cycle engine of the LPM testbench: drives ita_lpm (keys, table access, reset),
// samples every output once per cycle, checks it against the longest-prefix model and the
// chapter "Prefix-match engine (LPM)". tick() waits for the falling edge of cycle n, reads the
// outputs of cycle n and drives the inputs of cycle n. With that numbering:
//   key in n                   -> result in n + 9, in order, none without a key;
//   root or status access in r -> served in r + 1, answered in r + 3;
//   node access in r           -> served in some s > r, answered in s + 2 (s = answer - 2), at
//                                 the latest by the claim: r + 16 + k + 4 at level k;
//   o_ta_stall high in n       -> no key in n (the parser's result hold);
//   write executed in s        -> no o_irq_drained before s + 11, one by s + 12 when no other
//                                 write follows, none while a write requested before it waits.
// Commits: commit_begin installs the new route set next to the old one and each lookup records
// both answers; the commit write is requested at least 9 cycles later, so an older key saw the
// old set only. A key after the commit's service cycle must give the new set's answer, one in
// between either, never a third. +trace prints executed writes and drained pulses.
class ita_lpm_env;
  virtual ita_tb_lpm_if vif;
  ita_lpm_model cur_m;
  ita_lpm_model pend_m;
  ita_lpm_prog prog;
  int unsigned p4;
  int unsigned p6;
  int unsigned nhops;
  bit is_edge;

  longint n = 0;
  int unsigned errors = 0;
  bit in_reset = 0;
  bit trace = 0;  // +trace: executed writes and drained pulses

  // Lookups
  bit lkp_on = 0;
  int key_mode = 0;  // 0 mixed, 1 deep IPv6 (inside routes longer than /56)
  int unsigned kq_fam[$];
  bit [63:0] kq_key[$];
  typedef struct {
    longint      cyc;
    int unsigned fam;
    bit [63:0]   key;
    bit          hit_a;
    int unsigned nh_a;
    bit          two;
    bit          hit_b;
    int unsigned nh_b;
    int          gen;
  } lkp_t;
  lkp_t inflight[$];
  int gen = 0;
  longint commit_s[int];
  bit [72:0] rlist[$];  // the current routes, for drawing keys
  longint n_checked = 0;
  longint n_hit = 0;
  longint n_fam[4];
  longint n_window = 0;  // lookups between a commit's announcement and service
  longint n_window_old = 0;  // of those with distinct answers: old seen
  longint n_window_new = 0;  // new seen
  longint n_stall_holes = 0;
  int lat_min = 1000;
  int lat_max = 0;

  // Table access
  bit [15:0] tag = 0;
  bit ta_out = 0;  // an access is outstanding
  bit ta_out_wr = 0;
  bit ta_out_node = 0;
  int unsigned ta_out_lvl = 0;
  longint ta_req_c = 0;
  bit rsp_seen = 0;
  ta_rsp_t rsp_last;
  longint rsp_c = 0;
  int unsigned writes_exec = 0;
  int max_wait[N_LEVELS];
  longint n_stall = 0;
  bit stall_prev = 0;

  // Drain
  longint wr_s[$];  // service cycles of executed writes
  longint wr_req[$];  // request cycles of node and root writes
  longint wr_pair_r[$];  // executed writes: request cycle
  longint wr_pair_s[$];  // and service cycle
  longint irq_c[$];  // irq pulses not yet checked
  longint last_irq = -1;
  longint last_s_checked = -1;
  int drain_min = 1000;
  int drain_max = 0;
  longint n_irq = 0;

  // Init
  longint rst_release = 0;
  longint init_rise = -1;
  bit init_prev = 0;

  function new(virtual ita_tb_lpm_if v, int unsigned a4, int unsigned a6, int unsigned nh,
               bit is_edge_cfg);
    vif = v;
    trace = $test$plusargs("trace");
    p4 = a4;
    p6 = a6;
    nhops = nh;
    is_edge = is_edge_cfg;
    cur_m = new();
    pend_m = null;
    prog = new(a4, a6);
    foreach (max_wait[k]) max_wait[k] = 0;
    foreach (n_fam[k]) n_fam[k] = 0;
  endfunction

  function void err(string s);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", n, s);
  endfunction

  function void refresh_rlist();
    rlist.delete();
    foreach (cur_m.routes[k]) rlist.push_back(k);
  endfunction

  // Keys at a route's boundaries: first and last address inside, one below and one above.
  function void push_bounds(bit [72:0] rk);
    int unsigned f = rk[72:71];
    int unsigned len = rk[70:64];
    int unsigned w = ita_lpm_model::width(f);
    bit [63:0] unit = 64'd1 << (64 - w);
    bit [63:0] first = rk[63:0];
    bit [63:0] last = first | (~ita_lpm_model::mask(len) & ita_lpm_model::mask(w));
    kq_fam.push_back(f);
    kq_key.push_back(first);
    kq_fam.push_back(f);
    kq_key.push_back(last);
    if (first != 0) begin
      kq_fam.push_back(f);
      kq_key.push_back(first - unit);
    end
    if (last != ita_lpm_model::mask(w)) begin
      kq_fam.push_back(f);
      kq_key.push_back(last + unit);
    end
  endfunction

  function void draw_key(output int unsigned f, output bit [63:0] k);
    int unsigned sel = $urandom_range(0, 99);
    if (kq_key.size() > 0) begin
      f = kq_fam.pop_front();
      k = kq_key.pop_front();
      return;
    end
    if (key_mode == 1) begin
      for (int tries = 0; tries < 50; tries++) begin
        bit [72:0] rk = rlist[$urandom_range(0, rlist.size()-1)];
        if (rk[72:71] == 1 && rk[70:64] > 56) begin
          f = 1;
          k = rk[63:0] | ({$urandom, $urandom} & ~ita_lpm_model::mask(rk[70:64]));
          return;
        end
      end
    end
    if (sel < 3 || rlist.size() == 0) begin
      f = (sel == 0) ? 3 : $urandom_range(0, 2);
      k = {$urandom, $urandom} & ita_lpm_model::mask(ita_lpm_model::width(f));
    end else begin
      bit [72:0] rk = rlist[$urandom_range(0, rlist.size()-1)];
      int unsigned w;
      f = rk[72:71];
      w = ita_lpm_model::width(f);
      k = rk[63:0] |
          ({$urandom, $urandom} & ~ita_lpm_model::mask(rk[70:64]) & ita_lpm_model::mask(w));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------
  task tick();
    @(negedge vif.clk);
    n++;
    if (!in_reset) begin
      check_results();
      check_ta();
      check_stall();
      check_drain();
      check_init();
    end
    drive();
  endtask

  task ticks(int unsigned k);
    repeat (k) tick();
  endtask

  function void check_init();
    if (vif.init_done === 1'b1 && !init_prev) init_rise = n;
    if (vif.init_done !== 1'b1 && init_prev) err("o_init_done fell without a reset");
    init_prev = (vif.init_done === 1'b1);
  endfunction

  function void check_results();
    while (inflight.size() > 0 && inflight[0].cyc + LATENCY < n) begin
      err($sformatf("no result for the key of cycle %0d", inflight[0].cyc));
      void'(inflight.pop_front());
    end
    if (vif.res.vld !== 1'b0) begin
      lkp_t l;
      bit hit;
      int unsigned nh;
      if (vif.res.vld !== 1'b1) begin
        err("o_res.vld unknown");
        return;
      end
      if (inflight.size() == 0 || inflight[0].cyc + LATENCY != n) begin
        err("result without a key 9 cycles before");
        return;
      end
      l = inflight.pop_front();
      hit = vif.res.hit;
      nh = int'(vif.res.nhop);
      lat_min = (int'(n - l.cyc) < lat_min) ? int'(n - l.cyc) : lat_min;
      lat_max = (int'(n - l.cyc) > lat_max) ? int'(n - l.cyc) : lat_max;
      n_checked++;
      n_fam[l.fam]++;
      if (hit) n_hit++;
      if (!l.two) begin
        if (hit !== l.hit_a || nh != l.nh_a)
          err($sformatf(
              "lookup f%0d key %h (cycle %0d): got hit %0d nhop %0d, expected hit %0d nhop %0d",
              l.fam,
              l.key,
              l.cyc,
              hit,
              nh,
              l.hit_a,
              l.nh_a
              ));
      end else begin
        bit is_a = (hit === l.hit_a && nh == l.nh_a);
        bit is_b = (hit === l.hit_b && nh == l.nh_b);
        bit late = commit_s.exists(l.gen) && commit_s[l.gen] >= 0 && l.cyc > commit_s[l.gen];
        n_window++;
        if (l.hit_a != l.hit_b || l.nh_a != l.nh_b) begin
          if (is_a) n_window_old++;
          if (is_b) n_window_new++;
        end
        if (late && !is_b)
          err($sformatf(
              {
                "lookup f%0d key %h (cycle %0d, after the commit in %0d): got %0d/%0d, ",
                "new set %0d/%0d"
              },
              l.fam,
              l.key,
              l.cyc,
              commit_s[l.gen],
              hit,
              nh,
              l.hit_b,
              l.nh_b
              ));
        else if (!late && !is_a && !is_b)
          err($sformatf(
              {
                "lookup f%0d key %h (cycle %0d, commit window): got %0d/%0d, old %0d/%0d, ",
                "new %0d/%0d"
              },
              l.fam,
              l.key,
              l.cyc,
              hit,
              nh,
              l.hit_a,
              l.nh_a,
              l.hit_b,
              l.nh_b
              ));
      end
    end
  endfunction

  function void check_ta();
    if (vif.ta_rsp.vld === 1'b1) begin
      if (!ta_out) begin
        err("table-access answer without an access");
        return;
      end
      if (vif.ta_rsp.tag != tag) err("table-access answer with a wrong tag");
      rsp_seen = 1;
      rsp_last = vif.ta_rsp;
      rsp_c = n;
      ta_out = 0;
      if (ta_out_wr && !vif.ta_rsp.err) begin
        wr_s.push_back(n - 2);
        wr_pair_r.push_back(ta_req_c);
        wr_pair_s.push_back(n - 2);
        writes_exec++;
        if (trace) $display("trace: write requested %0d executed %0d", ta_req_c, n - 2);
      end
      if (ta_out_node) begin
        int w = int'(n - ta_req_c);
        if (w > max_wait[ta_out_lvl]) max_wait[ta_out_lvl] = w;
        if (w > int'(CLAIM_WAIT + ta_out_lvl + 4) && init_rise >= 0 && ta_req_c > init_rise)
          err($sformatf(
              "node access at level %0d answered %0d cycles after its request", ta_out_lvl, w));
      end else if (init_rise >= 0 && ta_req_c > init_rise && n != ta_req_c + 3) begin
        err($sformatf(
            "root or status access answered %0d cycles after its request (3)", n - ta_req_c));
      end
    end else if (vif.ta_rsp.vld !== 1'b0) err("o_ta_rsp.vld unknown");
  endfunction

  function void check_stall();
    if (vif.ta_stall === 1'b1) begin
      n_stall++;
      if (stall_prev) err("o_ta_stall high two cycles in a row");
      if (!ta_out || !ta_out_node) err("o_ta_stall without a node access waiting");
      else if (n - ta_req_c < CLAIM_WAIT)
        err($sformatf("o_ta_stall %0d cycles after the node access (claim wait 16)", n - ta_req_c));
    end else if (vif.ta_stall !== 1'b0) err("o_ta_stall unknown");
    stall_prev = (vif.ta_stall === 1'b1);
  endfunction

  function bit write_pending_in(longint a, longint b);
    foreach (wr_req[i]) if (wr_req[i] >= a && wr_req[i] <= b) return 1;
    if (ta_out && ta_out_wr && ta_req_c <= b) return 1;
    return 0;
  endfunction

  function void check_drain();
    if (vif.irq_drained === 1'b1) begin
      irq_c.push_back(n);
      n_irq++;
      if (trace) $display("trace: o_irq_drained %0d", n);
    end else if (vif.irq_drained !== 1'b0) err("o_irq_drained unknown");
    // Earliest: checked 3 cycles late, when every write executed by then has been answered.
    while (irq_c.size() > 0 && irq_c[0] + 3 <= n) begin
      longint p = irq_c.pop_front();
      bit since = 0;
      foreach (wr_s[i]) begin
        if (wr_s[i] <= p && wr_s[i] > p - DRAIN_CYCLES)
          err($sformatf(
              "o_irq_drained in %0d, %0d cycles after a write (at least 11)", p, p - wr_s[i]));
        if (wr_s[i] >= last_irq && wr_s[i] <= p - DRAIN_CYCLES) since = 1;
      end
      if (!since) err($sformatf("o_irq_drained in %0d without a write since the last one", p));
      // none pending: a write requested before p and not yet served in p
      foreach (wr_pair_r[i])
      if (wr_pair_r[i] < p && wr_pair_s[i] > p)
        err($sformatf(
            "o_irq_drained in %0d while the write requested in %0d waited (served %0d)",
            p,
            wr_pair_r[i],
            wr_pair_s[i]
            ));
      if (ta_out && ta_out_wr && ta_req_c < p)
        err($sformatf("o_irq_drained in %0d while the write requested in %0d waits", p, ta_req_c));
      last_irq = p;
    end
    // Latest: a write with no other write requested within 12 cycles after it.
    for (int i = 0; i < wr_s.size(); i++) begin
      longint s = wr_s[i];
      if (s <= last_s_checked || n != s + 14) continue;
      last_s_checked = s;
      if (write_pending_in(s + 1, s + 12)) continue;
      begin
        bit found = 0;
        foreach (irq_c[j])
        if (irq_c[j] >= s + DRAIN_CYCLES && irq_c[j] <= s + DRAIN_CYCLES + 1) begin
          found = 1;
          if (int'(irq_c[j] - s) < drain_min) drain_min = int'(irq_c[j] - s);
          if (int'(irq_c[j] - s) > drain_max) drain_max = int'(irq_c[j] - s);
        end
        if (last_irq >= s + DRAIN_CYCLES && last_irq <= s + DRAIN_CYCLES + 1) begin
          found = 1;
          if (int'(last_irq - s) < drain_min) drain_min = int'(last_irq - s);
          if (int'(last_irq - s) > drain_max) drain_max = int'(last_irq - s);
        end
        if (!found)
          err($sformatf("no o_irq_drained in %0d..%0d after the write in %0d", s + 11, s + 12, s));
      end
    end
    while (wr_s.size() > 64) void'(wr_s.pop_front());
    while (wr_req.size() > 64) void'(wr_req.pop_front());
    while (wr_pair_r.size() > 64) begin
      void'(wr_pair_r.pop_front());
      void'(wr_pair_s.pop_front());
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Inputs of the cycle
  // ---------------------------------------------------------------------------------------
  bit      req_now   = 0;
  ta_req_t req_next;

  function void drive();
    lpm_key_t k = '0;
    vif.ta_req <= req_now ? req_next : '0;
    req_now = 0;
    if (lkp_on && !in_reset && vif.init_done === 1'b1) begin
      if (vif.ta_stall === 1'b1) begin
        n_stall_holes++;
      end else begin
        lkp_t l;
        int unsigned f;
        bit [63:0] key;
        draw_key(f, key);
        k.vld = 1;
        k.family = lpm_family_e'(f[1:0]);
        k.addr = key;
        l.cyc = n;
        l.fam = f;
        l.key = key;
        cur_m.lookup(f, key, l.hit_a, l.nh_a);
        l.two = (pend_m != null);
        l.gen = gen;
        if (l.two) pend_m.lookup(f, key, l.hit_b, l.nh_b);
        else begin
          l.hit_b = l.hit_a;
          l.nh_b  = l.nh_a;
        end
        inflight.push_back(l);
      end
    end
    vif.key <= k;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Table access (one at a time, as CTL)
  // ---------------------------------------------------------------------------------------
  task ta(bit wr, bit [7:0] tbl, bit [19:0] idx, bit [127:0] wdata, output bit e,
          output bit [127:0] rdata);
    longint start;
    tag++;
    req_next = '0;
    req_next.vld = 1;
    req_next.tag = tag;
    req_next.wr = wr;
    req_next.table_id = table_id_e'(tbl);
    req_next.index = idx;
    req_next.wdata = wdata;
    req_now = 1;
    tick();  // the request is driven in this cycle
    ta_out = 1;
    ta_out_wr = wr && (tbl == 8'h20 || tbl == 8'h21);
    ta_out_node = (tbl == 8'h20);
    ta_out_lvl = idx[19:17];
    ta_req_c = n;
    if (ta_out_wr) wr_req.push_back(n);
    rsp_seen = 0;
    start = n;
    while (!rsp_seen) begin
      tick();
      if (in_reset) begin
        e = 1;
        rdata = '0;
        return;
      end
      if (n - start > 2000) begin
        err($sformatf("no answer to the table access (table %h index %h)", tbl, idx));
        ta_out = 0;
        e = 1;
        rdata = '0;
        return;
      end
    end
    e = rsp_last.err;
    rdata = rsp_last.rdata;
  endtask

  task wr(bit [7:0] tbl, bit [19:0] idx, bit [127:0] d, bit expect_err = 0);
    bit e;
    bit [127:0] r;
    ta(1, tbl, idx, d, e, r);
    if (e != expect_err)
      err($sformatf("write table %h index %h: err %0d, expected %0d", tbl, idx, e, expect_err));
  endtask

  task rd(bit [7:0] tbl, bit [19:0] idx, output bit [127:0] r, input bit expect_err = 0);
    bit e;
    ta(0, tbl, idx, '0, e, r);
    if (e != expect_err)
      err($sformatf("read table %h index %h: err %0d, expected %0d", tbl, idx, e, expect_err));
  endtask

  // Status index 0, checked against the writes the bench saw executed.
  task read_status(output bit drained);
    bit [127:0] r;
    longint q;
    bit recent = 0;
    rd(8'h22, 0, r);
    q = rsp_c - 2;
    foreach (wr_s[i]) if (wr_s[i] <= q && q - wr_s[i] < DRAIN_CYCLES) recent = 1;
    drained = r[0];
    if (recent && r[0]) err("status drained = 1 at most 10 cycles after an executed write");
    if (!recent && !r[0] && (wr_s.size() == 0 || q - wr_s[$] > DRAIN_CYCLES))
      err("status drained = 0 12 or more cycles after the last write");
    if (!r[1]) err("status init_done = 0 after o_init_done");
    if (r[31:16] != 16'(writes_exec))
      err($sformatf("status write count %0d, the bench saw %0d", r[31:16], 16'(writes_exec)));
  endtask

  task wait_drained();
    bit d = 0;
    int k = 0;
    while (!d) begin
      read_status(d);
      if (++k > 50) begin
        err("status never drained");
        return;
      end
    end
  endtask

  // Executes the last plan of the programmer: building writes under the old route set, then
  // the commit announced, the commit write, the new set installed, drained, nodes released.
  task execute(ita_lpm_model newm, bit [72:0] focus[$]);
    int nw = prog.w_tbl.size();
    if (!prog.has_commit) begin
      cur_m = newm;
      refresh_rlist();
      return;
    end
    for (int i = 0; i < nw - 1; i++) wr(prog.w_tbl[i], prog.w_idx[i], prog.w_data[i]);
    pend_m = newm;
    gen++;
    commit_s[gen] = -1;
    foreach (focus[i]) push_bounds(focus[i]);
    ticks(LATENCY + 1);
    foreach (focus[i]) push_bounds(focus[i]);
    wr(prog.w_tbl[nw-1], prog.w_idx[nw-1], prog.w_data[nw-1]);
    commit_s[gen] = rsp_c - 2;
    cur_m = newm;
    pend_m = null;
    refresh_rlist();
    foreach (focus[i]) push_bounds(focus[i]);
    wait_drained();
    prog.release_held();
  endtask

  task load_family(ita_lpm_model full, int unsigned f);
    ita_lpm_model m = cur_m.copy();
    bit [72:0] none[$];
    foreach (full.routes[k]) if (k[72:71] == f[1:0]) m.routes[k] = full.routes[k];
    if (!prog.plan(m, f, 0)) begin
      err($sformatf("route programmer: pools too small for family %0d of the route mix", f));
      return;
    end
    execute(m, none);
  endtask

  // Reset for k cycles (lookups and an access in flight are lost), then the init sweep.
  task reset(int unsigned k);
    in_reset = 1;
    vif.rst_n <= 1'b0;
    vif.key <= '0;
    vif.ta_req <= '0;
    repeat (k) @(negedge vif.clk) n++;
    inflight.delete();
    kq_fam.delete();
    kq_key.delete();
    ta_out = 0;
    pend_m = null;
    wr_s.delete();
    wr_req.delete();
    wr_pair_r.delete();
    wr_pair_s.delete();
    irq_c.delete();
    last_irq = -1;
    writes_exec = 0;
    stall_prev = 0;
    cur_m = new();
    refresh_rlist();
    prog.reset_all();
    init_prev = 0;
    init_rise = -1;
    vif.rst_n <= 1'b1;
    rst_release = n;  // the first cycle with i_rst_n high
    in_reset = 0;
  endtask

  task wait_init();
    int unsigned k = 0;
    while (vif.init_done !== 1'b1) begin
      tick();
      if (++k > 100000) begin
        err("o_init_done never rose");
        return;
      end
    end
  endtask

  function void finish();
    $display("MEASURE lpm_lookups_checked = %0d lookups", n_checked);
    $display("MEASURE lpm_lookups_hit = %0d lookups", n_hit);
    $display("MEASURE lpm_lookups_ipv4 = %0d lookups", n_fam[0]);
    $display("MEASURE lpm_lookups_ipv6 = %0d lookups", n_fam[1]);
    $display("MEASURE lpm_lookups_mpls = %0d lookups", n_fam[2]);
    $display("MEASURE lpm_lookups_reserved_family = %0d lookups", n_fam[3]);
    if (n_checked > 0) begin
      $display("MEASURE lpm_latency_min = %0d cycles", lat_min);
      $display("MEASURE lpm_latency_max = %0d cycles", lat_max);
    end
    $display("MEASURE lpm_commit_window_lookups = %0d lookups", n_window);
    $display("MEASURE lpm_commit_window_old = %0d lookups", n_window_old);
    $display("MEASURE lpm_commit_window_new = %0d lookups", n_window_new);
    $display("MEASURE lpm_ta_stall_pulses = %0d pulses", n_stall);
    $display("MEASURE lpm_drain_irqs = %0d pulses", n_irq);
    if (drain_max > 0) begin
      $display("MEASURE lpm_drain_irq_after_write_min = %0d cycles", drain_min);
      $display("MEASURE lpm_drain_irq_after_write_max = %0d cycles", drain_max);
    end
    foreach (max_wait[k])
    $display("MEASURE lpm_node_access_max_wait_level%0d = %0d cycles", k, max_wait[k]);
    if (inflight.size() > 0) err($sformatf("%0d lookups without a result", inflight.size()));
  endfunction
endclass : ita_lpm_env
