// ita_ing_test_linerate: 64-byte frames on every active port with tvalid held high from frame
// to frame (zero gap), core bus always ready: zero drops, every frame out byte-exact with its
// metadata, and one core word in every ready cycle in which two sources have a frame waiting
// or a frame is in progress. A frame counts as waiting from its last beat plus the crossing
// and pipeline cycles the specification gives (rows visible one source cycle per row after
// the commit, the status entry 3 to 4 core cycles, 6 to 7 core cycles to the first word) plus
// +due_slack (default 3) core cycles, until its first word is out. The number of ready cycles
// with a frame waiting that long is printed: zero means that every frame left within that
// latency, so the aggregator kept up with the ports (the packer run is the one that makes
// frames wait). The port and core clock periods come from plusargs (nominal and
// other ratios).
class ita_ing_test_linerate extends ita_ing_test_base;
  int unsigned nact;

  function new(ita_ing_env env, int unsigned n_frames, int unsigned nact);
    super.new("linerate", env, n_frames);
    this.nact = nact;
  endfunction

  virtual task body();
    ita_frame q[MAX_PORTS][$];
    int unsigned rx_ps;
    int unsigned core_ps;
    int unsigned slack;
    int unsigned rows;
    int unsigned due;
    if (!$value$plusargs("rx_ps=%d", rx_ps)) rx_ps = 2560;
    if (!$value$plusargs("core_ps=%d", core_ps)) core_ps = 1600;
    if (!$value$plusargs("due_slack=%d", slack)) slack = 3;
    rows = (64 + env.nbytes - 1) / env.nbytes;
    // slowest port: rx_ps + 3 * (nact - 1)
    due  = (rows * (rx_ps + 3 * nact) + core_ps - 1) / core_ps + 4 + 7 + slack;
    for (int unsigned p = 0; p < nact; p++) begin
      env.mac[p].env = env;
      env.mac[p].due_cycles = due;
      for (int unsigned i = 0; i < n_frames; i++) begin
        ita_frame f;
        f = raw_frame(64, $sformatf("p%0d", p));
        q[p].push_back(f);
        expect_mac(p, f);
      end
    end
    env.rdy_pct = 100;
    env.track_wait = 1;
    send_all(q);
    env.drain(20000);
    env.track_wait = 0;
    $display("linerate: %0d frames of 64 bytes on each of %0d ports, zero gap, due %0d cycles",
             n_frames, nact, due);
    $display("linerate: %0d ready cycles with a frame waiting, %0d without a word",
             env.n_wait_cycles, env.n_gaps);
    require(env.n_gaps == 0, "a ready cycle without a word while a frame was waiting");
  endtask
endclass : ita_ing_test_linerate
