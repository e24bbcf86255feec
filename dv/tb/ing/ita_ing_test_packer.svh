// ita_ing_test_packer: every MAC port and the inject port fill their FIFOs with complete
// frames of 60 to 300 bytes while the core bus is held not ready; then the bus is released.
// While two or more sources hold frames, and inside every frame, the aggregator must issue
// one word every cycle, and every frame must start on the lane right after the previous
// frame's end (shared words); every frame byte-exact with its metadata.
class ita_ing_test_packer extends ita_ing_test_base;
  function new(ita_ing_env env, int unsigned n_frames);
    super.new("packer", env, n_frames);
  endfunction

  virtual task body();
    ita_frame    q[MAX_PORTS][$];
    ita_frame    inj[$];
    int unsigned k;
    int unsigned starts0;
    int unsigned packed0;
    int unsigned words0;
    // at most a quarter of a FIFO per port
    k = (env.rows_per_port / 4) / ((300 + env.nbytes - 1) / env.nbytes);
    if (k > n_frames) k = n_frames;
    for (int unsigned p = 0; p < env.nports; p++) begin
      for (int unsigned i = 0; i < k; i++) begin
        ita_frame f;
        f = raw_frame($urandom_range(60, 300), $sformatf("p%0d", p));
        q[p].push_back(f);
        expect_mac(p, f);
      end
    end
    for (int unsigned i = 0; i < k; i++) begin
      ita_frame f;
      ita_frame e;
      f = raw_frame($urandom_range(60, 300), "inj");
      e = new();
      e.stack_name = f.stack_name;
      e.data = f.data;
      e.meta.src_port = port_t'(env.nports);
      e.meta.len = len_t'(f.len());
      e.meta.inj_mode = INJ_DIRECTED;
      e.meta.inj_port = port_t'(i % env.nports);
      e.meta.inj_queue = queue_t'(i % env.nqueues);
      env.sb.expect_frame(env.nports, e, 0, f);
      inj.push_back(f);
    end
    env.hold_rdy_low = 1;
    env.rdy_pct = 100;
    env.inj.valid_pct = 100;
    fork
      send_all(q);
      foreach (inj[i]) begin
        byte unsigned h[16];
        ita_inj_drv::header(h, INJ_DIRECTED, 0, i % env.nports, i % env.nqueues, 0);
        env.inj.send(h, inj[i]);
      end
    join
    repeat (300) @(posedge env.vcore.clk);
    starts0 = env.n_starts;
    packed0 = env.n_packed;
    words0 = env.n_words;
    env.track_wait = 1;
    @(posedge env.vcore.clk);
    for (int unsigned p = 0; p <= env.nports; p++) begin
      for (int unsigned i = 0; i < k; i++) env.frame_due(p, env.vcore.cyc);
    end
    env.hold_rdy_low = 0;
    env.drain(50000);
    env.track_wait = 0;
    $display("packer: %0d frames from %0d sources, %0d words", k * (env.nports + 1),
             env.nports + 1, env.n_words - words0);
    $display(
        "packer: %0d ready cycles with two sources waiting or inside a frame, %0d without a word",
        env.n_wait_cycles, env.n_gaps);
    $display("packer: %0d of %0d frame starts on the lane after the previous end",
             env.n_packed - packed0, env.n_starts - starts0);
    require(env.n_wait_cycles > 0, "no cycle with frames waiting");
    require(env.n_gaps == 0, "a ready cycle without a word while sources held frames");
    require(env.n_packed - packed0 + 1 == env.n_starts - starts0,
            "a frame did not start on the lane after the previous frame's end");
  endtask
endclass : ita_ing_test_packer
