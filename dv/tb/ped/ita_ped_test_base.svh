// ita_ped_test_base: base of the dispatcher tests: frame helpers (unicast, multicast copies,
// bad cell counts), a traffic thread, coverage goals and the common end of a run (drain, end
// checks, summary).
virtual class ita_ped_test_base;
  ita_ped_env env;
  string name;
  int unsigned n_frames;
  int unsigned next_id = 0;
  int unsigned errors = 0;
  // Frame mix
  int unsigned bad_pct = 3;
  int unsigned mcast_pct = 8;
  int unsigned cpu_pct = 12;  // frames to the CPU port
  int unsigned long_pct = 10;  // frames above 1,518 bytes
  int unsigned max_pend = 24;  // frames handed to the scheduler model ahead
  // Traffic thread
  bit tr_run = 0;
  bit tr_busy = 0;
  ita_ped_frame last_sent;  // first frame of the last buffer sent

  function new(string name, ita_ped_env env, int unsigned n_frames);
    this.name     = name;
    this.env      = env;
    this.n_frames = n_frames;
  endfunction

  pure virtual task body();

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s: %s", env.vif.cyc, name, msg);
  endfunction

  // "match" or "MISMATCH" (a function keeps the string unpadded).
  static function string verdict(bit ok);
    if (ok) return "match";
    return "MISMATCH";
  endfunction

  function void require(bit cond, string what);
    if (!cond) error({"not reached: ", what});
    else $display("COVERED %s", what);
  endfunction

  function int unsigned rand_len();
    int unsigned r;
    int unsigned k;
    r = $urandom_range(0, 99);
    if (r < 35) return $urandom_range(60, 128);
    if (r < 55) begin
      k = $urandom_range(1, 24);
      return $urandom_range(k * CELL_B - 1 < 60 ? 60 : k * CELL_B - 1, k * CELL_B + 1);
    end
    if (r < 100 - long_pct) return $urandom_range(129, 1518);
    return $urandom_range(1519, CFG.MAX_FRAME_B);
  endfunction

  function int unsigned rand_port();
    if ($urandom_range(0, 99) < cpu_pct) return NM;
    return $urandom_range(0, NM - 1);
  endfunction

  // Hand the frames of one buffer (one per port in ports) to the scheduler model, once the
  // buffer model has room for its cells.
  task send_buf(int unsigned len, int unsigned ports[$], bit mcast, bit bad = 0);
    ita_ped_buf   b;
    ita_ped_frame f;
    b = new(next_id, len);
    b.random_shape();
    b.mcast = mcast;
    b.copies_left = ports.size();
    while (!env.bm.place(b)) @(posedge env.vif.clk);
    foreach (ports[i]) begin
      f = new(next_id++, ports[i], $urandom_range(0, CFG.NQUEUES - 1), b);
      f.placed();
      if (bad) f.make_bad();
      if (i == 0) last_sent = f;
      env.sched.pend[ports[i]].push_back(f);
    end
    while (env.sched.pending() >= max_pend) @(posedge env.vif.clk);
  endtask

  // One frame to port p (or a random port) of the test's mix.
  task send_one(int port = -1, int len = -1);
    int unsigned ports[$];
    int unsigned l;
    bit          mc;
    l  = (len < 0) ? rand_len() : len;
    mc = ($urandom_range(0, 99) < mcast_pct);
    ports.push_back((port < 0) ? rand_port() : port);
    if (mc && port < 0) begin
      int unsigned n;
      n = $urandom_range(2, (NP < 4) ? NP : 4);
      while (ports.size() < n) begin
        int unsigned q;
        q = $urandom_range(0, NP - 1);
        if (!(q inside {ports})) ports.push_back(q);
      end
    end
    send_buf(l, ports, mc, ($urandom_range(0, 99) < bad_pct));
  endtask

  task send_random(int unsigned n);
    repeat (n) send_one();
  endtask

  task traffic();
    tr_busy = 1;
    while (tr_run) send_one();
    tr_busy = 0;
  endtask

  task start_traffic();
    tr_run = 1;
    fork
      traffic();
    join_none
  endtask

  task stop_traffic();
    tr_run = 0;
    while (tr_busy) @(posedge env.vif.clk);
  endtask

  // MAC knobs for every port.
  function void macs(int unsigned ready_pct, bit pause_on, int unsigned pause_pct = 30);
    foreach (env.mac[p]) begin
      env.mac[p].ready_pct = ready_pct;
      env.mac[p].pause_on  = pause_on && (p < NM);
      env.mac[p].pause_pct = pause_pct;
    end
  endfunction

  task run();
    body();
    env.drain();
    env.end_check("end of run");
    env.report();
    check_goals();
    // A run with read holds must have had some while frames were being read.
    if (env.bm.hold_pct != 0) require(env.bm.n_hold_busy > 0, "read holds while frames are read");
  endtask

  virtual function void check_goals();
  endfunction
endclass : ita_ped_test_base
