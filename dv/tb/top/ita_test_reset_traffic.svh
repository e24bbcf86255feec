// ita_test_reset_traffic: reset under traffic. Random traffic of ita_seq_unicast runs from the
// MAC ports; when about half of a round's frames are out, every reset is asserted, one by one
// in random order, while frames are on the wire in both directions. The drivers stop at their
// next frame boundary (a MAC restarts on a frame boundary), the resets are released in random
// order, the init sweep is awaited and the tables are written again. Each round's traffic is
// checked by the scoreboard up to its reset window; in the window, cut, aborted and unknown
// frames are tolerated (counted) and frames still pending are lost; a frame from before a
// reset that leaves after the init sweep is an error at any time. After the rounds a last
// phase must pass the scoreboard and the counter check on its own (the sweep cleared the
// counters). The run starts from random initial state (+verilator+rand+reset+2) with
// assertions on.
// Plusargs: +frames=N per phase (default 600), +resets=N reset rounds (default 2),
// +rand_pct=P (stacks drawn by the solver, default 10).
class ita_test_reset_traffic extends ita_test_base;
  int unsigned frames;
  int unsigned rounds;
  ita_seq_unicast seq;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("reset_traffic", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 600;
    if (!$value$plusargs("resets=%d", rounds)) rounds = 2;
  endfunction

  local task setup_agents();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode  = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max  = 8;
      env.mon[p].ready_pct = 60 + $urandom_range(40);
      env.mon[p].pause_en  = 1'b1;
    end
  endtask

  local task configure();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      int unsigned ml;
      ml = (p % 2 == 1) ? 1518 : env.cfg.max_frame;
      env.regs.set_port(p, 1'b1, 1'b1, ml);
      env.mdl.tbl.max_len[p] = ml;
    end
    bs.apply(env);
  endtask

  local task queue_frames(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame f;
      f = seq.gen_frame($urandom_range(env.cfg.nports - 1));
      void'(env.send(f));
    end
  endtask

  virtual task body();
    bit ok;
    bs  = new();
    seq = new(env, bs);
    if ($value$plusargs("rand_pct=%d", seq.rand_pct))
      $display("%s: %0d%% of the stacks by the solver", name, seq.rand_pct);
    reset_all(40, 20);
    init();
    configure();
    setup_agents();
    for (int unsigned r = 0; r < rounds; r++) begin
      longint unsigned t0;
      queue_frames(frames);
      // Run until about half of the frames are out, then reset everything under traffic.
      t0 = env.crif.core_cycle;
      while (env.sb.received < env.sb.all.size() / 2 && env.crif.core_cycle - t0 < 400000)
      @(posedge env.crif.core_clk);
      repeat ($urandom_range(500)) @(posedge env.crif.core_clk);
      $display("%s: round %0d: resets asserted at core cycle %0d, %0d frames received", name, r,
               env.crif.core_cycle, env.sb.received);
      env.sb.tolerant = 1'b1;
      assert_resets(30);
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        ita_frame f;
        while (env.drv[p].mbx.try_get(f));
      end
      while (!env.drivers_idle()) @(posedge env.crif.core_clk);
      repeat (100) @(posedge env.crif.core_clk);
      reset_all(20 + $urandom_range(100), 30);
      init();
      env.sb.new_epoch();
      // The next round's traffic is checked in full until its own reset window.
      env.sb.tolerant = 1'b0;
      configure();
    end
    // Last phase: checked in full
    env.sb.tolerant = 1'b0;
    queue_frames(frames);
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail("traffic did not drain");
    env.sb.finish();
    check_counters(1'b0);
  endtask
endclass : ita_test_reset_traffic
