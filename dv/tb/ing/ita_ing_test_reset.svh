// ita_ing_test_reset: reset under traffic.
// Phase 1, a port's reset: every port sends mixed frames with short gaps under random core-bus
// back-pressure; in the middle, one port's receive domain is reset (the frame it is sending
// is cut) for at least the minimum reset length of the integration chapter (two cycles of the
// slowest clock), as is the core reset below. Frames of the other ports must all come out. Of that
// port, the frames sent before the reset may be lost or, when their first word was already
// out, completed at their announced length and marked err (the specification's source-reset
// rule); the cut frame must not come out; every frame sent after the reset must come out.
// Phase 2, the core reset: traffic on every port, then the core reset for some cycles (the
// MAC drivers pause at the reset and resume after it): whatever was in flight may be lost
// (the core-bus monitor and the scoreboard forget it), and the core bus must restart clean.
// With the init sweep not yet done again, every frame is dropped as DROP_RX_DISABLED and the
// inject stream waits (tready low); after init done every frame must come out, the waiting
// injected frame included.
class ita_ing_test_reset extends ita_ing_test_base;
  int unsigned rst_port;
  bit settled[MAX_PORTS];  // frames sent from now on must come out

  function new(ita_ing_env env, int unsigned n_frames);
    super.new("reset", env, n_frames);
    env.sb.tolerate_aborted = 1;
  endfunction

  virtual function void before_send(int unsigned p, ita_frame f);
    expect_mac(p, f, !settled[p]);
  endfunction

  function void make_lists(ref ita_frame q[MAX_PORTS][$], input int unsigned n);
    for (int unsigned p = 0; p < env.nports; p++) begin
      q[p].delete();
      env.mac[p].owner = this;
      env.mac[p].gap_max = 3;
      // Lab-min's core bus carries 80 Gb/s, less than its four ports at line rate: half load
      env.mac[p].duty_pct = env.is_edge ? 100 : 50;
      for (int unsigned i = 0; i < n; i++) begin
        q[p].push_back(raw_frame(rand_len(600), $sformatf("p%0d", p)));
      end
    end
  endfunction

  task port_reset();
    ita_frame q[MAX_PORTS][$];
    rst_port = $urandom_range(0, env.nports - 1);
    foreach (settled[p]) settled[p] = (p != rst_port);
    make_lists(q, n_frames);
    fork
      send_all(q);
      begin
        repeat ($urandom_range(200, 800)) @(posedge env.vmac[rst_port].clk);
        // cut a frame: wait for a beat in the middle of one
        while (!(env.vmac[rst_port].tvalid === 1'b1 && env.vmac[rst_port].tlast === 1'b0))
        @(posedge env.vmac[rst_port].clk);
        env.vmac[rst_port].rst_n <= 1'b0;
        // at least the minimum reset length (two cycles of the slowest clock)
        repeat (env.min_rst_cycles(
            rst_port
        ) + $urandom_range(
            0, 8
        ))
        @(posedge env.vmac[rst_port].clk);
        // frames sent from the release on must come out
        settled[rst_port] = 1;
        env.vmac[rst_port].rst_n <= 1'b1;
        $display("reset: port %0d reset under traffic, %0d frames cut", rst_port,
                 env.mac[rst_port].n_cut);
      end
    join
    env.drain(100000);
  endtask

  task core_reset();
    ita_frame q[MAX_PORTS][$];
    ita_frame f;
    ita_frame e;
    byte unsigned h[16];
    foreach (settled[p]) settled[p] = 0;
    make_lists(q, n_frames / 2);
    fork
      send_all(q);
      begin
        repeat ($urandom_range(300, 900)) @(posedge env.vcore.clk);
        foreach (env.mac[p]) env.mac[p].pause = 1;
        env.in_reset = 1;
        env.mon.stop = 1;
        env.vcfg.rst_n <= 1'b0;
        env.vcfg.init_done <= 1'b0;
        init_done = 0;
        repeat (env.min_rst_cycles(
            env.nports + 1
        ) + $urandom_range(
            0, 35
        ))
        @(posedge env.vcore.clk);
        env.vcfg.rst_n <= 1'b1;
        // forget what was in flight
        env.sb.forget_all();
        env.mon.reset();
        env.mon.words.delete();
        env.mon.frames.delete();
        repeat (4) @(posedge env.vcore.clk);
        env.mon.stop = 0;
        env.in_reset = 0;
        // init sweep not done: frames are dropped as receive disabled; the sources leave
        // their reset a few cycles after the core
        repeat (20) @(posedge env.vcore.clk);
        foreach (settled[p]) settled[p] = 1;
        foreach (env.mac[p]) env.mac[p].pause = 0;
      end
    join
    $display("reset: core reset under traffic done");
    // a batch while the init sweep is not done, and an injected frame that must wait
    make_lists(q, 5);
    f = raw_frame(100, "inj");
    e = new();
    e.stack_name = f.stack_name;
    e.data = f.data;
    e.meta.src_port = port_t'(env.nports);
    e.meta.len = len_t'(f.len());
    e.meta.inj_mode = INJ_DIRECTED;
    e.meta.inj_port = port_t'(1);
    e.meta.inj_queue = queue_t'(0);
    env.sb.expect_frame(env.nports, e, 0, f);
    ita_inj_drv::header(h, INJ_DIRECTED, 0, 1, 0, 0);
    fork
      env.inj.send(h, f);
      begin
        send_all(q);
        repeat (300) @(posedge env.vcore.clk);
        require(env.inj.n_sent == 0, "an injected frame was taken before the init sweep");
        init_done = 1;
        env.vcfg.init_done <= 1'b1;
        repeat (300) @(posedge env.vcore.clk);
        make_lists(q, n_frames / 4);
        send_all(q);
      end
    join
  endtask

  virtual task body();
    env.rdy_pct   = 90;
    env.stall_max = 4;
    port_reset();
    core_reset();
    $display("reset: %0d frames came out marked err after a source reset (%0d with filler rows)",
             env.sb.n_aborted, env.sb.n_aborted_fill);
  endtask
endclass : ita_ing_test_reset
