// ita_em_test_notify: learn-notify mode and the learn queue through table access (chapter
// "Exact-match engine", sections Learning, Learn-notify mode, Configuration table, Table
// access), under lookups in every cycle.
//   notify   LEARN_MODE 2 with NTF_LEVEL at half the queue depth: source misses queue up (no
//            entry is learned), IRQ_EM_LEARN_NTF pulses when the fill reaches the level, the
//            queue fills and further events are dropped (EMEV_LEARN_QFULL); the CPU reads
//            TBL_EM_LEARNQ (each entry, its move flag and the fill before the read checked
//            against the bench's queue), first as many reads as the depth with lookups still
//            making events, then with learn enables off until a read returns valid 0;
//            moves (a dynamic entry of another port) queue with the move flag; a second round
//            reaches the level again and pulses again;
//   levels   NTF_LEVEL 0 and a level above the queue depth never pulse;
//   hardware a CPU read in hardware mode pops the head (checked against the bench's queue;
//            stall ignored, so no slot is free for the learn engine meanwhile); mode off keeps
//            the queued entries and admits nothing, hardware mode then takes them;
//   errors   a write to TBL_EM_LEARNQ, index 1 of TBL_EM_LEARNQ and TBL_EM_CFG, a write of
//            LEARN_MODE 3: answered with err, nothing changed (read back).
class ita_em_test_notify extends ita_em_test_base;
  function new(ita_em_env env);
    super.new("notify", env);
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

  // Read the learn queue until a read returns valid 0 (bounded).
  task drain_lq(string what);
    ita_em_ta_op op;
    int unsigned k;
    k = 0;
    do begin
      lq_read(op);
      k++;
    end while (op.done && op.rdata[65] && k < 4 * env.lq_depth + 8);
    if (op.rdata[65]) env.error($sformatf("notify: %s: learn queue never read empty", what));
  endtask

  task expect_err(ita_em_ta_op op, string what);
    env.ta_push(op);
    env.wait_ta();
    if (!op.done || !op.rsp_err) env.error($sformatf("notify: %s: not answered with err", what));
  endtask

  task body();
    em_key_t ks[$];
    int unsigned ntf0;
    int unsigned lvl;
    int unsigned kept;
    ita_em_ta_op op;
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    env.learn_pct = 100;
    lvl = env.lq_depth / 2;
    // A few dynamic entries for moves.
    for (int unsigned i = 0; i < 4; i++) begin
      em_key_t k;
      int unsigned tbl;
      int unsigned idx;
      em_entry_t e;
      k = new_unicast();
      void'(place(k, tbl, idx));
      e = mk_entry(k);
      e.is_static = 1'b0;
      e.dest.kind = EMD_PORT;
      e.dest.index = GROUP_W'(0);
      write_wait(tbl, idx, e);
      env.port_of[k] = 1;
      ks.push_back(k);
    end
    for (int unsigned i = 0; i < 3 * env.lq_depth; i++) begin
      em_key_t k;
      k = new_unicast();
      ks.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
    end
    cfg_write(2, 1'b0, 1'b0, 0, 0, lvl);
    for (int unsigned round = 0; round < 2; round++) begin
      ntf0 = env.n_ntf_irq;
      env.sfocus = ks;
      env.focus = ks;
      env.focus_pct = 100;
      env.focus_near_pct = 0;
      env.ticks(4 * env.lq_depth + 40);
      require(env.n_ntf_irq == ntf0 + 1, $sformatf(
              "round %0d: %0d notify pulses, expected 1", round, env.n_ntf_irq - ntf0));
      require(env.lq.size() == env.lq_depth, "the learn queue did not fill");
      for (int unsigned i = 0; i < env.lq_depth; i++) lq_read(op);
      env.learn_pct = 0;
      env.ticks(12);
      drain_lq($sformatf("round %0d", round));
      env.sfocus.delete();
      env.focus.delete();
      env.focus_pct = 0;
      env.learn_pct = 100;
    end
    foreach (ks[i]) if (i >= 4) require(!installed(ks[i]), "a key was learned in notify mode");
    require(env.n_drop_full > 0, "no event dropped by a full queue");
    require(env.n_lq_reads_valid >= 2 * env.lq_depth, "too few valid learn-queue reads");
    // Levels that never pulse.
    for (int unsigned l = 0; l < 2; l++) begin
      ntf0 = env.n_ntf_irq;
      cfg_write(2, 1'b0, 1'b0, 0, 0, (l == 0) ? 0 : env.lq_depth + 1);
      env.sfocus = ks;
      env.focus = ks;
      env.focus_pct = 100;
      env.ticks(4 * env.lq_depth + 40);
      env.sfocus.delete();
      env.focus.delete();
      env.focus_pct = 0;
      env.learn_pct = 0;
      env.ticks(12);
      drain_lq("levels");
      env.learn_pct = 100;
      require(env.n_ntf_irq == ntf0, "a level of 0 or above the depth pulsed");
    end
    // Hardware mode, stall ignored (no free slot): a CPU read pops an entry, which is then
    // not learned; off mode keeps the rest and admits nothing; hardware mode learns them.
    env.deaf = 1'b1;
    cfg_write(1, 1'b0, 1'b0, 0, 0, 0);
    env.sfocus = ks;
    env.focus = ks;
    env.focus_pct = 100;
    env.ticks(4 * env.lq_depth + 40);
    lq_read(op);
    require(op.done && op.rdata[65], "hardware mode: learn-queue read returned no entry");
    cfg_write(0, 1'b0, 1'b0, 0, 0, 0);
    env.ticks(6);
    kept = env.lq.size();
    env.ticks(100);  // off: no event admitted (the env's model admits none)
    env.deaf = 1'b0;
    env.learn_pct = 0;
    env.ticks(200);  // off: the learn engine takes nothing, idle slots or not
    require(kept > 0 && env.lq.size() == kept, "off mode: the queue did not keep its entries");
    env.sfocus.delete();
    env.focus.delete();
    env.focus_pct = 0;
    cfg_write(1, 1'b0, 1'b0, 0, 0, 0);
    env.wait_lq_empty(2000, "hardware after off");
    cfg_write(0, 1'b0, 1'b0, 0, 0, 0);
    // Errors: nothing changes.
    op = new(1'b1, TBL_EM_LEARNQ, 0, '1);
    expect_err(op, "learn-queue write");
    op = new(1'b0, TBL_EM_LEARNQ, 1, '0);
    expect_err(op, "learn-queue index 1");
    op = new(1'b0, TBL_EM_CFG, 1, '0);
    expect_err(op, "configuration index 1");
    op = new(1'b1, TBL_EM_CFG, 0, 128'h3 | (128'h1 << 2));
    expect_err(op, "LEARN_MODE 3");
    begin
      int unsigned sw;
      int unsigned fl;
      cfg_read(sw, fl);  // compared with the model: still learning off, aging off
    end
  endtask
endclass : ita_em_test_notify
