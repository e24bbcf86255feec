// ita_ing_test_base: base of the aggregator tests: frame makers, the aggregator's frame
// rules as the specification states them (receive disabled or before the init sweep: dropped
// as DROP_RX_DISABLED; below 60 bytes: DROP_RUNT; longer than the port maximum: truncated to
// it and marked err and err_trunc; tuser on the last beat: marked err; inject header decoded
// into the metadata and stripped, an invalid one dropped as DROP_INJECT_HEADER), parallel
// port traffic and the common end of a run.
virtual class ita_ing_test_base;
  ita_ing_env  env;
  string       name;
  int unsigned n_frames;
  int unsigned next_id                      = 0;
  len_t        max_len         [MAX_PORTS];
  bit          rx_en           [MAX_PORTS];
  bit          init_done                    = 1;
  bit          lost_is_overflow             = 0;

  function new(string name, ita_ing_env env, int unsigned n_frames);
    this.name = name;
    this.env = env;
    this.n_frames = n_frames;
    foreach (max_len[p]) begin
      max_len[p] = env.vcfg.max_len[p];
      rx_en[p]   = 1;
    end
  endfunction

  pure virtual task body();

  // Called by a MAC driver before it sends f on port p (tests that decide expectations at
  // send time override it).
  virtual function void before_send(int unsigned p, ita_frame f);
  endfunction

  function ita_frame raw_frame(int unsigned len, string nm);
    ita_frame f;
    f = new();
    f.stack_name = $sformatf("%s#%0d", nm, next_id);
    f.id = next_id++;
    repeat (len) f.data.push_back(8'($urandom));
    // the frame number in bytes 12-15 helps reading a failure
    if (len >= 16) begin
      f.data[12] = 8'(f.id >> 24);
      f.data[13] = 8'(f.id >> 16);
      f.data[14] = 8'(f.id >> 8);
      f.data[15] = 8'(f.id);
    end
    return f;
  endfunction

  // What the aggregator must make of a MAC frame sent on port p.
  function void expect_mac(int unsigned p, ita_frame f, bit may_drop = 0);
    ita_frame e;
    if (!rx_en[p] || !init_done) begin
      env.sb.expect_drop(DROP_RX_DISABLED, f.len());
      return;
    end
    if (f.len() < MIN_FRAME) begin
      env.sb.expect_drop(DROP_RUNT, f.len());
      return;
    end
    e = new();
    e.stack_name = f.stack_name;
    e.id = f.id;
    if (f.len() > max_len[p]) begin
      for (int unsigned i = 0; i < max_len[p]; i++) e.data.push_back(f.data[i]);
      e.err_trunc = 1;
    end else begin
      e.data = f.data;
      e.mac_err = f.mac_err;
    end
    e.meta = '0;
    e.meta.src_port = port_t'(p);
    e.meta.len = len_t'(e.data.size());
    e.meta.inj_mode = INJ_NONE;
    env.sb.expect_frame(p, e, may_drop, f);
  endfunction

  // Random frame length: mostly short, some long, few jumbo (where the port allows).
  function int unsigned rand_len(int unsigned max_b);
    int unsigned r;
    r = $urandom_range(0, 99);
    if (r < 50 || max_b <= 128) return $urandom_range(60, (max_b < 128) ? max_b : 128);
    if (r < 85 || max_b <= 600) return $urandom_range(129, (max_b < 600) ? max_b : 600);
    if (r < 98 || max_b <= 1518) return $urandom_range(601, (max_b < 1518) ? max_b : 1518);
    return $urandom_range(1519, max_b);
  endfunction

  // Send the per-port frame lists in parallel, each port in its own clock domain.
  task send_all(ita_frame q[MAX_PORTS][$]);
    // the inner process waits only for the port processes it starts
    fork
      begin
        for (int unsigned p = 0; p < env.nports; p++) begin
          automatic int unsigned pp = p;
          fork
            env.mac[pp].run(q[pp]);
          join_none
        end
        wait fork;
      end
    join
  endtask

  task run(int unsigned drain_cycles);
    body();
    env.drain(drain_cycles);
    env.report();
    env.sb.final_check(lost_is_overflow);
    post_check();
  endtask

  // Checks of a test after the scoreboard's final check.
  virtual function void post_check();
  endfunction

  function void require(bit cond, string what);
    if (!cond) env.sb.error({name, ": ", what});
  endfunction
endclass : ita_ing_test_base
