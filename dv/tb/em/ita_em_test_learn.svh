// ita_em_test_learn: hardware learning (chapter "Exact-match engine", sections Learning,
// Maintenance slots and their ordering, Read-after-write forwarding, Events and interrupts),
// every phase under lookups in every cycle with o_ta_stall honoured unless said otherwise.
// The env decides every learn re-check from its own model (which queue entry, found or not,
// which way or slot, which event) and checks the events, interrupts, results and reads.
//   new      +learns unicast source keys with fixed ingress ports, each looked up again and
//            again (duplicate events: one entry per key, EMEV_LEARN_DUP for the rest), some
//            multicast source keys (no event), table-access writes to learned entries while
//            they are looked up (a CPU write and learn writes to the entry in flight);
//   moves    half of the keys come from another port (EMEV_LEARN_MOVE, flags kept); static
//            entries looked up from other ports (no event, never moved);
//   queued   with the stall ignored no slot is free: events queue up to the queue depth and
//            the rest are dropped (EMEV_LEARN_QFULL); meanwhile table access turns queued
//            keys into static entries (re-check: EMEV_LEARN_DUP) and dynamic entries of
//            another port (EMEV_LEARN_MOVE); then the queue drains;
//   pair     a learned key looked up from changing ports (moves queue up); each idle slot
//            left for a claim is where the learn engine's slot goes, and a table-access
//            write of the key's entry requested three cycles later is held behind that
//            slot's write: a lookup sees a learn write in stage R's cycle and a CPU write in
//            stage C's cycle (both forwarding paths at once);
//   capacity a bucket of table 0 filled by learning, the overflow into table 1; then table 1
//            and most of the CAM filled through table access and a second bucket learned
//            until the CAM is full and learn failures come (EMEV_LEARN_FAIL with
//            IRQ_EM_LEARN_FAIL);
//   gap      LEARN_GAP set: events closer than the gap are dropped and counted;
//   rate     learn rate with a lookup in every cycle (claims honoured) and with no lookups,
//            against the chapter's figures (one learn per 32 cycles, one per 2 cycles);
//   readback every location (Lab-min) or a sample (Edge-switch) read through table access.
// Required: every event kind of learning seen, every way of placement used, learn writes that
// changed a lookup in flight at every execution offset -1..+5 except +4 in both tables and
// the CAM (+4 is the slot's own cycle, which carries no lookup); in the capacity phase the
// keys are learned one at a time with every lookup on the key being learned, so that one
// insert lands at every offset.
class ita_em_test_learn extends ita_em_test_base;
  int unsigned learns;
  em_key_t keys[$];

  function new(ita_em_env env);
    super.new("learn", env);
    learns = (env.nb > 64) ? 200 : 20;
    void'($value$plusargs("learns=%d", learns));
  endfunction

  function em_key_t new_unicast();
    em_key_t k;
    do begin
      k = env.rand_key();
      k.mac[40] = 1'b0;
    end while (installed(
        k
    ) || env.port_of.exists(
        k
    ));
    return k;
  endfunction

  function int unsigned other_port(int unsigned p);
    int unsigned q;
    do q = $urandom_range(0, env.nports); while (q == p);
    return q;
  endfunction

  function int unsigned learned(em_key_t ks[$]);
    int unsigned c;
    c = 0;
    foreach (ks[i]) if (installed(ks[i])) c++;
    return c;
  endfunction

  // One key at a time, both lookups of every cycle on it (near misses aside), until its
  // re-check is done: the learn write lands at every offset of some lookup's flight.
  // Returns the learn events it took.
  task learn_one(em_key_t k, int unsigned max);
    int unsigned c;
    int unsigned ev0;
    ev0 = env.n_evt[EMEV_LEARN_INSERT] + env.n_evt[EMEV_LEARN_FAIL];
    env.sfocus.delete();
    env.sfocus.push_back(k);
    env.focus = env.sfocus;
    env.focus_pct = 100;
    env.focus_near_pct = 0;
    c = 0;
    while (env.n_evt[EMEV_LEARN_INSERT] + env.n_evt[EMEV_LEARN_FAIL] == ev0 && c < max) begin
      env.tick();
      c++;
    end
    env.wait_lq_empty(40 * env.lq_depth + 400, "learn one key");
    if (env.n_evt[EMEV_LEARN_INSERT] + env.n_evt[EMEV_LEARN_FAIL] == ev0) begin
      env.error($sformatf(
                "learn: key %s neither inserted nor failed in %0d cycles", env.key_str(k), max));
    end
  endtask

  // Location of key k in the model (where 0/1/2 and index); 0 when absent.
  function bit where_is(em_key_t k, output int unsigned tbl, output int unsigned idx);
    em_result_t r;
    r   = env.model.lookup_at(k, env.n + 100);
    tbl = r.where;
    idx = r.loc;
    return r.hit;
  endfunction

  task phase_new();
    em_key_t mc[$];
    for (int unsigned i = 0; i < learns; i++) begin
      em_key_t k;
      k = new_unicast();
      keys.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
    end
    // Multicast sources: never an event.
    for (int unsigned i = 0; i < 4; i++) begin
      em_key_t k;
      k = env.rand_key();
      k.mac[40] = 1'b1;
      mc.push_back(k);
    end
    env.learn_pct = 100;
    begin
      em_key_t all[$];
      all = keys;
      foreach (mc[i]) all.push_back(mc[i]);
      env.sfocus = all;
      env.focus  = all;
    end
    env.focus_pct = 100;
    env.focus_near_pct = 5;
    for (int unsigned c = 0; c < 200 * learns && learned(keys) < keys.size(); c++) begin
      // A CPU write now and then to a learned entry under lookup: new destination or flags.
      if (env.ta_idle() && $urandom_range(0, 29) == 0) begin
        int unsigned tbl;
        int unsigned idx;
        em_key_t k;
        k = keys[$urandom_range(0, keys.size()-1)];
        if (where_is(k, tbl, idx)) begin
          em_entry_t e;
          e = env.model.ent[env.model.flat(tbl, idx)];
          e.dest.kind = EMD_PORT;
          e.dest.index = GROUP_W'($urandom_range(0, env.nports));
          e.mirror = 1'($urandom);
          e.copy_cpu = 1'($urandom);
          void'(ta_write(tbl, idx, e));
        end
      end
      env.tick();
    end
    env.ticks(60);
    require(learned(keys) == keys.size(), $sformatf(
            "new: %0d of %0d keys learned", learned(keys), keys.size()));
    foreach (mc[i]) require(!installed(mc[i]), "new: a multicast source was learned");
  endtask

  task phase_moves();
    int unsigned moves0;
    em_key_t st[$];
    moves0 = env.n_evt[EMEV_LEARN_MOVE];
    for (int unsigned i = 0; i < keys.size(); i += 2) begin
      env.port_of[keys[i]] = other_port(env.port_of[keys[i]]);
    end
    // Static entries, looked up as sources from ports other than theirs.
    for (int unsigned i = 0; i < 4; i++) begin
      em_key_t k;
      int unsigned tbl;
      int unsigned idx;
      em_entry_t e;
      k = new_unicast();
      if (!place(k, tbl, idx)) continue;
      e = mk_entry(k);
      e.is_static = 1'b1;
      e.dest.kind = EMD_PORT;
      e.dest.index = GROUP_W'($urandom_range(0, env.nports));
      write_wait(tbl, idx, e);
      env.port_of[k] = other_port(e.dest.index);
      st.push_back(k);
    end
    begin
      em_key_t all[$];
      all = keys;
      foreach (st[i]) all.push_back(st[i]);
      env.sfocus = all;
      env.focus = all;
      env.focus_near_pct = 0;
    end
    env.ticks(60 * keys.size());
    require(env.n_evt[EMEV_LEARN_MOVE] > moves0 + keys.size() / 4, $sformatf(
            "moves: only %0d EMEV_LEARN_MOVE", env.n_evt[EMEV_LEARN_MOVE] - moves0));
    foreach (st[i]) begin
      em_result_t r;
      r = env.model.lookup_at(st[i], env.n);
      require(r.hit && r.is_static, "moves: a static entry is gone or no longer static");
    end
  endtask

  task phase_queued();
    em_key_t q[$];
    em_key_t st_q[$];
    int unsigned full0;
    int unsigned dup0;
    int unsigned mov0;
    full0 = env.n_drop_full;
    dup0  = env.n_evt[EMEV_LEARN_DUP];
    mov0  = env.n_evt[EMEV_LEARN_MOVE];
    for (int unsigned i = 0; i < env.lq_depth + 4; i++) begin
      em_key_t k;
      k = new_unicast();
      q.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
    end
    env.deaf = 1'b1;
    env.sfocus = q;
    env.focus = q;
    env.focus_near_pct = 0;
    env.ticks(3 * env.lq_depth + 40);
    // Three keys in the queue made entries by the CPU: static of another port, static of the
    // queued event's port, dynamic of another port.
    begin
      em_key_t inq[$];
      int unsigned inp[$];
      foreach (env.lq[j]) begin
        bit seen;
        seen = 1'b0;
        foreach (inq[m]) if (inq[m] == env.lq[j].key) seen = 1'b1;
        if (!seen) begin
          inq.push_back(env.lq[j].key);
          inp.push_back(env.lq[j].port);
        end
      end
      require(inq.size() >= 3, "queued: fewer than 3 keys in the learn queue");
      for (int unsigned i = 0; i < 3 && i < inq.size(); i++) begin
        int unsigned tbl;
        int unsigned idx;
        em_entry_t   e;
        if (!place(inq[i], tbl, idx)) begin
          require(1'b0, "queued: no free place for a CPU entry");
          continue;
        end
        e = mk_entry(inq[i]);
        e.is_static = (i < 2);
        e.dest.kind = EMD_PORT;
        e.dest.index = GROUP_W'((i == 1) ? inp[i] : other_port(inp[i]));
        write_wait(tbl, idx, e);
        if (i < 2) st_q.push_back(inq[i]);
      end
    end
    env.ticks(20);
    require(env.n_drop_full > full0, "queued: no event dropped by a full queue");
    env.learn_pct = 0;
    env.ticks(10);
    env.deaf = 1'b0;
    env.wait_lq_empty(40 * env.lq_depth + 400, "queued");
    env.learn_pct = 100;
    env.ticks(40);
    require(env.n_evt[EMEV_LEARN_DUP] > dup0 + 1, "queued: no EMEV_LEARN_DUP of a static entry");
    require(env.n_evt[EMEV_LEARN_MOVE] > mov0, "queued: no EMEV_LEARN_MOVE of a queued key");
    foreach (st_q[i]) begin
      em_result_t r;
      r = env.model.lookup_at(st_q[i], env.n);
      require(r.hit && r.is_static, "queued: a static entry changed");
    end
    foreach (q[i]) keys.push_back(q[i]);
  endtask

  task phase_capacity();
    int unsigned b0;
    int unsigned b1;
    int unsigned fail0;
    int unsigned ins_cam0;
    em_key_t ks[$];
    fail0 = env.n_evt[EMEV_LEARN_FAIL];
    // A bucket of table 0 with no valid way, learned full; the overflow goes to table 1.
    do b0 = $urandom_range(0, nb - 1); while (free_ways(0, b0) < 4 && nb > 8);
    ks.delete();
    for (int unsigned i = 0; i < 6; i++) begin
      em_key_t k;
      do k = key_for_bucket(0, b0); while (installed(k) || env.port_of.exists(k) || k.mac[40]);
      ks.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
    end
    foreach (ks[i]) learn_one(ks[i], 2000);
    require(free_ways(0, b0) == 0, "capacity: table-0 bucket not full after learning");
    foreach (ks[i]) keys.push_back(ks[i]);
    // Table 1 full and all but two CAM slots, through table access (lookups still running,
    // learn enables off, so that the two CAM slots stay free for the next step).
    env.sfocus = keys;
    env.focus = keys;
    env.focus_pct = 50;
    env.learn_pct = 0;
    env.ticks(12);
    for (int unsigned b = 0; b < nb; b++) begin
      for (int unsigned w = 0; w < 4; w++) begin
        em_key_t   k;
        em_entry_t e;
        if (env.model.ent[env.model.flat(1, 4*b+w)].valid) continue;
        do k = key_for_bucket(1, b); while (installed(k));
        e = mk_entry(k);
        write_wait(1, 4 * b + w, e);
      end
    end
    for (int unsigned s = 2; s < ncam; s++) begin
      em_key_t k;
      if (env.model.ent[env.model.flat(2, s)].valid) continue;
      do k = env.rand_key(); while (installed(k));
      write_wait(2, s, mk_entry(k));
    end
    for (int unsigned s = 0; s < 2; s++) write_wait(2, s, '0);
    // A second bucket of table 0: four ways, then the CAM, then failures.
    do b1 = $urandom_range(0, nb - 1); while (b1 == b0 || (free_ways(0, b1) < 4 && nb > 8));
    ks.delete();
    for (int unsigned i = 0; i < free_ways(0, b1) + free_cam() + 4; i++) begin
      em_key_t k;
      do k = key_for_bucket(0, b1); while (installed(k) || env.port_of.exists(k) || k.mac[40]);
      ks.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
    end
    ins_cam0 = free_cam();
    env.learn_pct = 100;
    foreach (ks[i]) learn_one(ks[i], 2000);
    require(free_cam() == 0, "capacity: CAM not full after learning into a full table");
    require(ins_cam0 > 0, "capacity: no free CAM slot to learn into");
    require(env.n_evt[EMEV_LEARN_FAIL] > fail0 + 2, "capacity: fewer than 3 learn failures");
  endtask

  function int unsigned free_ways(int unsigned tbl, int unsigned b);
    int unsigned c;
    c = 0;
    for (int unsigned w = 0; w < 4; w++) if (!env.model.ent[env.model.flat(tbl, 4*b+w)].valid) c++;
    return c;
  endfunction

  function int unsigned free_cam();
    int unsigned c;
    c = 0;
    for (int unsigned s = 0; s < ncam; s++) if (!env.model.ent[env.model.flat(2, s)].valid) c++;
    return c;
  endfunction

  // A learned key whose lookups come from a port other than its entry's (moves queue up),
  // with table-access writes of its entry placed right behind the learn engine's writes.
  task phase_pair();
    em_key_t k;
    int unsigned p0;
    p0 = env.n_fwd_pair;
    k = new_unicast();
    env.port_of[k] = $urandom_range(0, env.nports);
    learn_one(k, 2000);
    env.pair_key = k;
    env.pair_on  = 1'b1;
    env.sfocus.delete();
    env.sfocus.push_back(k);
    env.focus = env.sfocus;
    env.focus_pct = 100;
    env.focus_near_pct = 0;
    for (int unsigned i = 0; i < 40; i++) begin
      env.port_of[k] = $urandom_range(0, env.nports);
      env.ticks(25);
    end
    env.pair_on = 1'b0;
    env.wait_ta();
    env.wait_lq_empty(40 * env.lq_depth + 400, "pair");
    $display("learn: pair: %0d table-access writes placed behind a learn slot, %0d lookups %s",
             env.n_pair_ops, env.n_fwd_pair - p0, "changed by writes in both t+1 and t+2");
    require(env.n_fwd_pair > p0, "pair: no lookup changed by writes in both t+1 and t+2");
    keys.push_back(k);
  endtask

  task phase_gap();
    int unsigned gap0;
    em_key_t ks[$];
    gap0 = env.n_drop_gap;
    cfg_write(1, 1'b0, 1'b0, 50, 0, 0);
    for (int unsigned i = 0; i < 8; i++) begin
      em_key_t k;
      k = new_unicast();
      ks.push_back(k);
    end
    env.sfocus = ks;
    env.focus  = ks;
    env.ticks(600);
    require(env.n_drop_gap > gap0 + 10, "gap: fewer than 10 events dropped by LEARN_GAP");
    cfg_write(1, 1'b0, 1'b0, 0, 0, 0);
    env.wait_lq_empty(2000, "gap");
  endtask

  // Learn slots per cycle while the queue holds entries: with a lookup in every cycle (claims
  // honoured after stall_delay cycles) and with no lookups at all.
  task phase_rate();
    longint c0;
    int unsigned s0;
    int unsigned nl;
    real cyc_per;
    env.sfocus.delete();
    env.focus.delete();
    env.focus_pct = 0;
    env.pool_pct  = 0;
    env.near_pct  = 0;  // random source keys: every unicast one is new
    env.ticks(200);
    c0 = env.n;
    s0 = env.learn_slot_cyc.size();
    env.ticks(4000);
    nl = env.learn_slot_cyc.size() - s0;
    cyc_per = (nl > 0) ? real'(env.n - c0) / real'(nl) : 1.0e9;
    $display("MEASURE em_learn_cycles_full_load = %0.2f cycles", cyc_per);
    $display("learn: %0d learn slots in %0d cycles of full-rate lookups, stall delay %0d", nl,
             env.n - c0, env.stall_delay);
    require(
        nl > 0 && cyc_per <= 32.0, $sformatf(
        "rate: %0.2f cycles per learn under full-rate lookups, the chapter's bound is 32", cyc_per
        ));
    // Queue full (stall ignored), then no lookups: the queue drains one learn per 2 cycles.
    env.deaf = 1'b1;
    env.ticks(200);
    env.deaf = 1'b0;
    env.lkp_enable = 1'b0;
    env.ticks(12);
    s0 = env.learn_slot_cyc.size();
    env.wait_lq_empty(400, "rate");
    nl = env.learn_slot_cyc.size() - s0;
    if (nl > 1) begin
      longint first;
      longint last;
      first = env.learn_slot_cyc[s0];
      last = env.learn_slot_cyc[$];
      cyc_per = real'(last - first) / real'(nl - 1);
      $display("MEASURE em_learn_cycles_idle = %0.2f cycles", cyc_per);
      require(cyc_per <= 2.0, $sformatf(
              "rate: %0.2f cycles per learn without lookups, the chapter's figure is 2", cyc_per));
    end else begin
      require(1'b0, "rate: the queue did not fill for the idle-rate measurement");
    end
    env.lkp_enable = 1'b1;
    env.pool_pct   = 60;
    env.near_pct   = 25;
  endtask

  task readback();
    int unsigned nr;
    nr = (nb > 64) ? 1500 : 8 * nb + ncam;
    for (int unsigned i = 0; i < nr; i++) begin
      int unsigned tbl;
      int unsigned idx;
      if (nb > 64) begin
        rand_loc(tbl, idx);
      end else begin
        env.model.unflat(i, tbl, idx);
      end
      read_wait(tbl, idx);
    end
  endtask

  task body();
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    cfg_write(1, 1'b0, 1'b0, 0, 0, 0);
    phase_new();
    phase_moves();
    phase_queued();
    phase_pair();
    phase_capacity();
    phase_gap();
    phase_rate();
    cfg_write(0, 1'b0, 1'b0, 0, 0, 0);
    env.sfocus.delete();
    env.focus = keys;
    env.focus_pct = 50;
    readback();
    env.focus.delete();
    env.focus_pct = 0;
    require(env.n_evt[EMEV_LEARN_INSERT] > learns, "fewer inserts than keys");
    require(env.n_evt[EMEV_LEARN_DUP] > 0, "no EMEV_LEARN_DUP");
    require(env.n_evt[EMEV_LEARN_QFULL] > 0, "no EMEV_LEARN_QFULL");
    require(env.n_fail_irq == env.n_evt[EMEV_LEARN_FAIL],
            "learn-fail interrupts and events differ");
    // Offset +4 cannot occur: a slot's entry write comes four cycles after the slot, whose
    // cycle carries no lookup.
    for (int t = 0; t < 3; t++) begin
      for (int e = 0; e < 7; e++) begin
        if (e == 5) begin
          require(env.cov[1][t][e] == 0, "a lookup in the cycle of a maintenance slot");
          continue;
        end
        require(env.cov[1][t][e] > 0, $sformatf(
                "no lookup changed by a learn write to %s at execution offset %0d",
                t == 2 ? "the CAM" : (t == 0 ? "table 0" : "table 1"),
                e - 1
                ));
      end
    end
  endtask
endclass : ita_em_test_learn
