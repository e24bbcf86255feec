// ita_ing_test_reset_multi: resets of several domains at once, in random order, under
// traffic. In each of four rounds every MAC port sends mixed frames and the CPU model injects
// valid frames, with random core-bus back-pressure; at a random time a random set of two or
// more domains (MAC ports, the control clock of the inject port, the core clock; the core in
// rounds 1 and 3, the control clock in rounds 0 and 3) is reset: each domain's reset is
// asserted at a random offset in its own clock, all are low together for a while, and each is
// released in random order, every one held for at least the minimum reset length of the
// integration chapter (two cycles of the block's slowest clock). Round 2 (no core reset) has
// frames of 900 bytes and more and begins its resets while a frame of one of its MAC ports is
// in progress on the core bus (wait_in_progress).
// Expected (aggregator chapter, "Hazards"; integration chapter, "Resets": any order, any time):
// * a source whose domain is reset: a frame still expected at the assertion may be lost or
//   come out cut (announced length, marked err, first row and metadata intact); frames sent
//   after its release come out byte-exact; the frame in progress at round 2 comes out
//   completed with filler rows, marked err;
// * sources not reset lose nothing, unless the core is reset: then whatever is in flight may
//   be lost (the bus monitor and the scoreboard forget it at the core release), no word comes
//   out while the core reset is low, the init sweep is redone (init done low until all domains
//   are released; the models pause meanwhile, see ita_ing_test_reset), and after it every
//   frame comes out byte-exact;
// * a core bus that restarts clean (protocol checks), no drop event, the receive events equal
//   the frames that came out.
class ita_ing_test_reset_multi extends ita_ing_test_base;
  int unsigned n_rounds = 4;
  bit inj_run;
  int unsigned n_inj = 0;
  int unsigned n_dom_resets = 0;
  bit core_low = 0;
  int unsigned n_inprog = 0;  // reset sets begun while a frame of one of them was in progress
  longint t_asserted[MAX_PORTS+2];  // time of each domain's last reset assertion
  string order_a;  // the domains in the order their resets were asserted
  string order_r;  // ... and released

  function new(ita_ing_env env, int unsigned n_frames);
    super.new("reset_multi", env, n_frames);
    env.sb.tolerate_aborted = 1;
  endfunction

  virtual function void before_send(int unsigned p, ita_frame f);
    expect_mac(p, f);
  endfunction

  task inject_one(int unsigned len);
    ita_frame f;
    ita_frame e;
    byte unsigned h[16];
    int unsigned port;
    int unsigned qid;
    f = raw_frame(len, "inj");
    port = $urandom_range(0, env.nports);
    qid = $urandom_range(0, env.nqueues - 1);
    e = new();
    e.stack_name = f.stack_name;
    e.data = f.data;
    e.meta = '0;
    e.meta.src_port = port_t'(env.nports);
    e.meta.len = len_t'(f.len());
    e.meta.inj_mode = INJ_DIRECTED;
    e.meta.inj_port = port_t'(port);
    e.meta.inj_queue = queue_t'(qid);
    env.sb.expect_frame(env.nports, e, 0, f);
    ita_inj_drv::header(h, INJ_DIRECTED, 0, port, qid, 0);
    env.inj.send(h, f);
    n_inj++;
  endtask

  task inject_loop();
    while (inj_run) inject_one(rand_len(600));
  endtask

  // The assertion of domain d's reset has taken effect (called one step after it).
  task asserted(int unsigned d);
    if (d < env.nports) begin
      env.sb.allow_drop(d);
    end else if (d == env.nports) begin
      env.sb.allow_drop(env.nports);
    end else begin
      core_low = 1;
      env.in_reset = 1;
      env.mon.stop = 1;
      foreach (env.mac[p]) env.mac[p].pause = 1;
      env.inj.pause = 1;
      init_done = 0;
      env.vcfg.init_done <= 1'b0;
      for (int unsigned s = 0; s <= env.nports; s++) env.sb.allow_drop(s);
    end
  endtask

  // Domain d's reset was released.
  task released(int unsigned d);
    if (d == env.nports + 1) begin
      // what was in flight is forgotten; the bus must restart clean
      env.sb.forget_all();
      env.mon.reset();
      env.mon.words.delete();
      env.mon.frames.delete();
      repeat (4) @(posedge env.vcore.clk);
      env.mon.stop = 0;
      env.in_reset = 0;
      core_low = 0;
    end
  endtask

  // While the core reset is low, no word is offered.
  task watch_core_low();
    bit was_low = 0;
    forever begin
      @(negedge env.vcore.clk);
      // from the second cycle of the reset on (the first edge in reset clears the output)
      if (was_low && env.vcfg.rst_n === 1'b0 && env.vcore.vld === 1'b1)
        env.sb.error("reset_multi: core word valid while the core reset is low");
      was_low = (env.vcfg.rst_n === 1'b0);
    end
  endtask

  // Round 2: the resets begin while a frame of 900 bytes or more from one of the MAC ports
  // to be reset is in progress on the core bus, its first word just taken (the bus 25% ready,
  // the ports at a tenth of their load meanwhile): most of its rows are still in its FIFO.
  task wait_in_progress(int unsigned doms[$]);
    bit hit = 0;
    env.rdy_pct = 25;
    foreach (env.mac[p]) env.mac[p].duty_pct = 10;
    for (int unsigned n = 0; n < 40000 && !hit; n++) begin
      @(negedge env.vcore.clk);
      foreach (doms[i]) begin
        if (doms[i] < env.nports && env.mon.open_src() == int'(doms[i]) &&
            env.mon.open_len() >= 900 && env.mon.open_bytes() <= 2 * env.nbytes)
          hit = 1;
      end
    end
    require(hit, "round 2: no frame of a port to be reset in progress on the bus");
    if (hit) n_inprog++;
  endtask

  task reset_set(int unsigned doms[$]);
    int unsigned n_low = 0;
    bit has_core = 0;
    foreach (doms[i]) if (doms[i] == env.nports + 1) has_core = 1;
    order_a = "";
    order_r = "";
    fork
      begin
        foreach (doms[i]) begin
          automatic int unsigned d = doms[i];
          fork
            begin
              // asserted at a random offset, in the domain's own clock
              repeat ($urandom_range(0, 10)) env.dom_edge(d);
              env.dom_edge(d);
              env.dom_drive(d, 1'b0);
              #1;
              t_asserted[d] = $time;
              order_a = {order_a, " ", env.dom_name(d)};
              asserted(d);
              n_low++;
              // all low together, then released in random order
              wait (n_low == doms.size());
              repeat ($urandom_range(0, 15)) env.dom_edge(d);
              while ($time - t_asserted[d] < longint'(env.min_rst_ps())) env.dom_edge(d);
              env.dom_edge(d);
              env.dom_drive(d, 1'b1);
              #1;
              order_r = {order_r, " ", env.dom_name(d)};
              released(d);
              n_dom_resets++;
            end
          join_none
        end
        wait fork;
      end
    join
    $display("reset_multi: asserted in the order%s; released in the order%s", order_a, order_r);
    if (has_core) begin
      // the init sweep again, then the sources resume
      repeat (50) @(posedge env.vcore.clk);
      init_done = 1;
      env.vcfg.init_done <= 1'b1;
      repeat (300) @(posedge env.vcore.clk);
      foreach (env.mac[p]) env.mac[p].pause = 0;
      env.inj.pause = 0;
    end
  endtask

  // The domains of round r: two or more, the core in rounds 1 and 3, the control clock in
  // rounds 0 and 3, random ports.
  function void pick_domains(int unsigned r, ref int unsigned doms[$]);
    int unsigned ports[$];
    int unsigned n;
    doms.delete();
    for (int unsigned p = 0; p < env.nports; p++) ports.push_back(p);
    ports.shuffle();
    if (r % 2 == 1) doms.push_back(env.nports + 1);
    if (r % 2 == 0 || r == 3 || $urandom_range(0, 1) == 1) doms.push_back(env.nports);
    n = $urandom_range(1, (env.nports < 3) ? env.nports : 3);
    for (int unsigned i = 0; i < n; i++) doms.push_back(ports[i]);
    doms.shuffle();
  endfunction

  virtual task body();
    fork
      watch_core_low();
    join_none
    for (int unsigned p = 0; p < env.nports; p++) begin
      env.mac[p].owner = this;
      env.mac[p].gap_max = 4;
      env.mac[p].duty_pct = env.is_edge ? 100 : 50;
    end
    env.rdy_pct = 90;
    env.stall_max = 4;
    env.inj.valid_pct = 90;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      ita_frame q[MAX_PORTS][$];
      int unsigned doms[$];
      for (int unsigned p = 0; p < env.nports; p++) begin
        for (int unsigned i = 0; i < n_frames; i++) begin
          q[p].push_back(
              raw_frame(
              (r == 2) ? $urandom_range(900, 1518) : rand_len(1000), $sformatf("r%0dp%0d", r, p)));
        end
      end
      pick_domains(r, doms);
      inj_run = 1;
      fork
        inject_loop();
        begin
          fork
            send_all(q);
            begin
              repeat ($urandom_range(300, 1200)) @(posedge env.vcore.clk);
              if (r == 2) wait_in_progress(doms);
              reset_set(doms);
              env.rdy_pct = 90;
              foreach (env.mac[p]) env.mac[p].duty_pct = env.is_edge ? 100 : 50;
            end
          join
          inj_run = 0;
        end
      join
      env.drain(100000);
    end
    // a clean batch after the last round
    begin
      ita_frame q[MAX_PORTS][$];
      for (int unsigned p = 0; p < env.nports; p++) begin
        for (int unsigned i = 0; i < 10; i++) q[p].push_back(raw_frame(rand_len(1518), "clean"));
      end
      fork
        send_all(q);
        for (int unsigned i = 0; i < 10; i++) inject_one(rand_len(1518));
      join
    end
    $display("reset_multi: %0d domain resets in %0d rounds, %0d frames injected, %0d cut",
             n_dom_resets, n_rounds, n_inj, env.inj.n_cut);
  endtask

  virtual function void post_check();
    int unsigned lost = 0;
    // the frame in progress at round 2 is completed with filler rows, marked err
    require(env.sb.n_aborted_fill >= n_inprog, $sformatf(
            "%0d reset sets hit a frame in progress, %0d frames came out with filler rows",
            n_inprog,
            env.sb.n_aborted_fill
            ));
    for (int unsigned s = 0; s <= env.nports; s++) lost += env.sb.lost_src[s];
    $display("reset_multi: %0d frames lost or cut at resets, %0d came out marked err %s", lost,
             env.sb.n_aborted, $sformatf("(%0d of them with filler rows)", env.sb.n_aborted_fill));
  endfunction
endclass : ita_ing_test_reset_multi
