// ita_em_test_age: the aging sweeper (chapter "Exact-match engine", sections Aging, Hit bits,
// Maintenance slots, Events and interrupts) with hardware learning on.
//   learn    active and idle dynamic keys learned from their ports; static entries written
//            through table access, half of them looked up as sources (hit bits set), half not;
//   sweep    aging on (AGE_PERIOD as below, AGE_NTF_EN set): the active keys and the active
//            static keys go on as source lookups from their own ports (no learn event), every
//            key (idle ones included) as destination lookups, which never set a hit bit.
//            The env attributes each EMEV_AGE_OUT to the next dynamic entry in sweep order
//            that no source lookup hit for a sweep time and checks every lookup against that,
//            so an age-out of an active or static entry, or out of sweep order, shows as a
//            wrong result; IRQ_EM_AGE_OUT with each age-out. Run until AGE_SWEEPS (read
//            through TBL_EM_CFG) has advanced by 3; then every idle dynamic entry is gone
//            (one age-out each), every active and every static entry is there;
//   relearn  aging off, the idle keys come back as sources: missed and learned again;
//   no ntf   (Lab-min) after a reset the same with AGE_NTF_EN clear: age-outs without the
//            interrupt.
// Aging is turned on only after every key is learned, with the sweeper at entry 0 (reset), so
// that the idle entries are removed in the second sweep in sweep order, which is what the
// env's attribution of each age-out assumes.
// Lookups: Lab-min in every cycle (claims honoured), AGE_PERIOD 2. Edge-switch: in every cycle
// for the first 20,000 cycles of the sweep, then in 30 % of the cycles, AGE_PERIOD 1 (a sweep
// of 16,416 visits each waiting for a claim would take about 330,000 cycles per sweep).
class ita_em_test_age extends ita_em_test_base;
  em_key_t act[$];
  em_key_t idle[$];
  em_key_t st_act[$];
  em_key_t st_idle[$];

  function new(ita_em_env env);
    super.new("age", env);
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

  function int unsigned present(em_key_t ks[$]);
    int unsigned c;
    c = 0;
    foreach (ks[i]) if (installed(ks[i])) c++;
    return c;
  endfunction

  task learn_keys(em_key_t ks[$]);
    int unsigned k;
    env.sfocus = ks;
    env.focus = ks;
    env.focus_pct = 100;
    env.focus_near_pct = 0;
    k = 0;
    while (present(
        ks
    ) < ks.size() && k < 400 * ks.size()) begin
      env.tick();
      k++;
    end
    env.ticks(40);
    require(present(ks) == ks.size(), "learn: not every key learned");
  endtask

  // Sources: the active keys; destinations: all keys. Until AGE_SWEEPS advanced by 3.
  task sweep_phase(bit edge_slow, string what);
    int unsigned s0;
    int unsigned s;
    int unsigned fl;
    longint c0;
    longint cmax;
    em_key_t dst[$];
    em_key_t src[$];
    src = act;
    foreach (st_act[i]) src.push_back(st_act[i]);
    dst = src;
    foreach (idle[i]) dst.push_back(idle[i]);
    foreach (st_idle[i]) dst.push_back(st_idle[i]);
    env.sfocus = src;
    env.focus = dst;
    env.focus_pct = 100;
    env.focus_near_pct = 0;
    cfg_read(s0, fl);
    c0 = env.n;
    cmax = c0 + ((nb > 64) ? 400_000 : 40_000);
    s = s0;
    while (((s - s0) & 16'hffff) < 3 && env.n < cmax) begin
      env.ticks((nb > 64) ? 5000 : 500);
      if (edge_slow && env.n - c0 > 20_000) env.lkp_pct = 30;
      cfg_read(s, fl);
    end
    env.lkp_pct = 100;
    $display("age: %s: AGE_SWEEPS %0d -> %0d in %0d cycles", what, s0, s, env.n - c0);
    require(((s - s0) & 16'hffff) >= 3, $sformatf(
            "%s: AGE_SWEEPS advanced by %0d only", what, (s - s0) & 16'hffff));
  endtask

  // Static entries (half of them looked up as sources later), then the dynamic keys learned,
  // with aging off, so that the sweeper (at entry 0 after reset) starts with every hit bit
  // of a learned entry set: its first sweep clears them, its second removes the idle ones in
  // sweep order.
  task setup(bit first);
    for (int unsigned i = 0; i < 4; i++) begin
      em_key_t k;
      int unsigned tbl;
      int unsigned idx;
      em_entry_t e;
      k = first ? new_unicast() : ((i % 2 == 0) ? st_act[i/2] : st_idle[i/2]);
      if (!place(k, tbl, idx)) continue;
      e = mk_entry(k);
      e.is_static = 1'b1;
      e.dest.kind = EMD_PORT;
      e.dest.index = GROUP_W'($urandom_range(0, env.nports));
      write_wait(tbl, idx, e);
      env.port_of[k] = e.dest.index;
      if (first && i % 2 == 0) st_act.push_back(k);
      else if (first) st_idle.push_back(k);
    end
    cfg_write(1, 1'b0, 1'b0, 0, 0, 0);
    begin
      em_key_t all[$];
      all = act;
      foreach (idle[i]) all.push_back(idle[i]);
      learn_keys(all);
    end
  endtask

  task age_round(bit ntf, string what);
    int unsigned ages0;
    int unsigned airq0;
    ages0 = env.n_evt[EMEV_AGE_OUT];
    airq0 = env.n_age_irq;
    cfg_write(1, 1'b1, ntf, 0, (nb > 64) ? 1 : 2, 0);
    sweep_phase(nb > 64, what);
    require(present(idle) == 0, $sformatf(
            "%s: %0d idle dynamic entries left after 3 sweeps", what, present(idle)));
    require(present(act) == act.size(), {what, ": an active dynamic entry was removed"});
    require(present(st_act) == st_act.size() && present(st_idle) == st_idle.size(), {
            what, ": a static entry was removed"});
    require(
        env.n_evt[EMEV_AGE_OUT] - ages0 == idle.size(), $sformatf(
        "%s: %0d age-outs for %0d idle entries", what, env.n_evt[EMEV_AGE_OUT] - ages0, idle.size()
        ));
    require(env.n_age_irq - airq0 == (ntf ? idle.size() : 0), {
            what, ": age-out interrupts not one per age-out with AGE_NTF_EN, none without"});
    // Aging off; the idle keys come back as sources: missed and learned again.
    cfg_write(1, 1'b0, 1'b0, 0, 0, 0);
    learn_keys(idle);
  endtask

  task body();
    int unsigned na;
    na = (nb > 64) ? 24 : 8;
    env.lkp_enable = 1'b1;
    env.lkp_pct = 100;
    env.learn_pct = 100;
    for (int unsigned i = 0; i < na; i++) begin
      em_key_t k;
      k = new_unicast();
      act.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
      k = new_unicast();
      idle.push_back(k);
      env.port_of[k] = $urandom_range(0, env.nports);
    end
    setup(1'b1);
    age_round(1'b1, "sweep with interrupt");
    if (nb <= 64) begin
      // Again from reset, with AGE_NTF_EN clear: age-outs without the interrupt.
      env.lkp_enable = 1'b0;
      env.do_reset(8);
      env.wait_init();
      env.tick();
      env.lkp_enable = 1'b1;
      env.lkp_pct = 100;
      setup(1'b0);
      age_round(1'b0, "sweep without interrupt");
    end
    cfg_write(0, 1'b0, 1'b0, 0, 0, 0);
    env.sfocus.delete();
    env.focus.delete();
    env.focus_pct = 0;
  endtask
endclass : ita_em_test_age
