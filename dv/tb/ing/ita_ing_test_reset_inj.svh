// ita_ing_test_reset_inj: reset of the inject port's own domain (the control clock) under
// traffic. Every MAC port sends mixed frames and the CPU model injects valid frames (pipeline
// and directed mode) back to back, with random core-bus back-pressure; three times, the
// control-domain reset is asserted: in the first and third round in the middle of an injected
// frame on the stream (right after a beat other than the last was taken), in the second while
// an injected frame of at least 1,200 bytes is in progress on the core bus (its first word
// just taken, the bus 25% ready, the MAC ports at a tenth of their load), so that most of its
// rows are still in the CPU FIFO. Each is held for at least the minimum reset length of the
// integration chapter (two cycles of the block's slowest clock, plus up to four control
// cycles). The CPU model shares that domain: it gives up the frame it is sending and starts a
// new frame after the release (the inject port takes the first beat after its reset as a
// frame's start).
// Expected (aggregator chapter, "Hazards", reset of one source's domain): every MAC frame
// comes out byte-exact; of the CPU port, a frame still expected when the reset is asserted may
// be lost, or come out at its announced length marked err (completed with filler rows, its
// first row and metadata intact); the cut frame never comes out complete; every frame injected
// after the release comes out byte-exact with its inject fields; no drop event. The first and
// third reset must cut a frame on the stream; the frame in progress at the second must come out
// completed with filler rows (the chapter's rule for a frame in progress), at its announced
// length, marked err.
class ita_ing_test_reset_inj extends ita_ing_test_base;
  int unsigned n_rounds = 3;
  bit inj_run = 1;
  bit long_inj = 0;  // inject frames of 1,200 bytes and more
  int unsigned n_inj = 0;
  int unsigned n_inprog = 0;  // resets while an injected frame was in progress on the bus

  function new(ita_ing_env env, int unsigned n_frames);
    super.new("reset_inj", env, n_frames);
    env.sb.tolerate_aborted = 1;
  endfunction

  virtual function void before_send(int unsigned p, ita_frame f);
    expect_mac(p, f);
  endfunction

  // One valid injected frame, registered as expected before it is sent.
  task inject_one(int unsigned len);
    ita_frame f;
    ita_frame e;
    byte unsigned h[16];
    int unsigned mode;
    int unsigned port;
    int unsigned qid;
    bit trace;
    int unsigned tid;
    f = raw_frame(len, "inj");
    trace = 1'($urandom);
    tid = $urandom_range(0, 65535);
    if ($urandom_range(0, 1) == 1) begin
      mode = INJ_PIPELINE;
      port = $urandom_range(0, env.nports - 1);
      qid  = 0;
    end else begin
      mode = INJ_DIRECTED;
      port = $urandom_range(0, env.nports);
      qid  = $urandom_range(0, env.nqueues - 1);
    end
    e = new();
    e.stack_name = f.stack_name;
    e.data = f.data;
    e.meta = '0;
    e.meta.src_port = port_t'(env.nports);
    e.meta.len = len_t'(f.len());
    e.meta.inj_mode = inject_mode_e'(mode);
    e.meta.inj_port = port_t'(port);
    e.meta.inj_queue = queue_t'(qid);
    e.meta.trace = trace;
    e.meta.trace_id = trace_id_t'(tid);
    env.sb.expect_frame(env.nports, e, 0, f);
    ita_inj_drv::header(h, mode, trace, port, qid, tid);
    env.inj.send(h, f);
    n_inj++;
  endtask

  task inject_loop();
    while (inj_run) inject_one(long_inj ? $urandom_range(1200, 1518) : rand_len(600));
  endtask

  task reset_rounds();
    int unsigned d;
    d = env.nports;  // the control-clock domain
    for (int unsigned r = 0; r < n_rounds; r++) begin
      int unsigned cut0;
      int unsigned n;
      repeat ($urandom_range(400, 1500)) @(posedge env.vcore.clk);
      if (r == 1) begin
        // an injected frame of 1,200 bytes or more in progress on the slow core bus, its first
        // word just taken: most of its rows are still in the CPU FIFO
        long_inj = 1;
        env.rdy_pct = 25;
        // the MAC ports at a tenth of their rate meanwhile, below what the slow bus carries
        foreach (env.mac[p]) env.mac[p].duty_pct = 10;
        do
        @(negedge env.vcore.clk);
        while (!(env.mon.open_src() == int'(env.nports) && env.mon.open_len() >= 1200 &&
                 env.mon.open_bytes() <= 2 * env.nbytes));
        n_inprog++;
      end else begin
        // in the middle of an injected frame: a beat other than the last is being taken
        do
        @(negedge env.vinj.clk);
        while (!(env.vinj.tvalid === 1'b1 && env.vinj.tready === 1'b1 && env.vinj.tlast === 1'b0));
      end
      cut0 = env.inj.n_cut;
      env.dom_edge(d);
      env.dom_drive(d, 1'b0);
      #1;
      env.sb.allow_drop(env.nports);
      n = env.min_rst_cycles(d) + $urandom_range(0, 4);
      repeat (n) env.dom_edge(d);
      env.dom_drive(d, 1'b1);
      $display("reset_inj: control-domain reset %0d held %0d control cycles (%0d ps, minimum %0d)",
               r, n, n * env.ctrl_ps, env.min_rst_ps());
      repeat (20) env.dom_edge(d);
      if (r != 1) begin
        require(env.inj.n_cut == cut0 + 1, $sformatf("reset %0d did not cut an injected frame", r));
      end
      long_inj = 0;
      env.rdy_pct = 90;
      foreach (env.mac[p]) env.mac[p].duty_pct = env.is_edge ? 100 : 50;
    end
  endtask

  virtual task body();
    ita_frame q[MAX_PORTS][$];
    for (int unsigned p = 0; p < env.nports; p++) begin
      env.mac[p].owner = this;
      env.mac[p].gap_max = 4;
      // Lab-min's core bus carries 80 Gb/s, less than its four ports at line rate: half load
      env.mac[p].duty_pct = env.is_edge ? 100 : 50;
      for (int unsigned i = 0; i < n_frames; i++) begin
        q[p].push_back(raw_frame(rand_len(1000), $sformatf("p%0d", p)));
      end
    end
    env.rdy_pct = 90;
    env.stall_max = 4;
    env.inj.valid_pct = 90;
    fork
      send_all(q);
      inject_loop();
      begin
        reset_rounds();
        inj_run = 0;
      end
    join
    // after the last reset: a clean batch
    for (int unsigned i = 0; i < 10; i++) inject_one(rand_len(1518));
    $display("reset_inj: %0d frames injected, %0d cut by a reset", n_inj, env.inj.n_cut);
  endtask

  virtual function void post_check();
    // the reset while a frame was in progress on the core bus: that frame is completed with
    // filler rows at its announced length and marked err (chapter, "Hazards")
    require(env.sb.n_aborted_fill >= n_inprog, $sformatf(
            "%0d resets hit a frame in progress, %0d frames came out completed with filler rows",
            n_inprog,
            env.sb.n_aborted_fill
            ));
    $display("reset_inj: CPU port: %0d frames lost or cut at a reset, %0d came out marked err %s",
             env.sb.lost_src[env.nports], env.sb.n_aborted,
             $sformatf("(%0d of them with filler rows)", env.sb.n_aborted_fill));
  endfunction
endclass : ita_ing_test_reset_inj
