// ita_sch_test_shaper: queue shapers and port shapers at several rates, 1 % of 25 Gb/s (205
// rate units) among them, each on its own port with its queue(s) backlogged and nothing else
// limiting it (dispatcher at 25 Gb/s per port, no pause, no other traffic on the port), the
// burst at least R x (N + 8). After a warm-up the charged bytes C of the frames decided in a
// window of +cycles cycles against R x W: MEASURE shaper_<name>_rate_error (basis points of
// the programmed rate), the specification's tolerance 1 %, and the chapter's bound
// |C - R x W| <= B + 2 x L + R x (N + 8) (section Shaper tolerance).
class ita_sch_test_shaper extends ita_sch_test_base;
  string  lbl  [$];
  bit     is_q [$];
  int     idx  [$];
  longint rate [$];
  longint burst[$];
  int     ovh  [$];
  int     kind [$];
  int     maxl [$];

  function new(ita_sch_env env);
    super.new("shaper", env);
  endfunction

  function void add(string l, bit q, int i, longint r, longint b, int o, int k, int m);
    lbl.push_back(l);
    is_q.push_back(q);
    idx.push_back(i);
    rate.push_back(r);
    burst.push_back(b);
    ovh.push_back(o);
    kind.push_back(k);
    maxl.push_back(m);
  endfunction

  task body();
    env.disp.fast = 1'b0;
    // name, queue shaper, global queue id or port, rate, burst, overhead, length kind, largest
    // frame of that kind
    add("queue_1pct", 1'b1, 0 * QPP + 0, 205, 256, 0, 1, 128);
    add("queue_10pct", 1'b1, 1 * QPP + 1, 2048, 2048, 24, 4, 1518);
    add("port_1pct", 1'b0, 2, 205, 256, 24, 1, 128);
    add("port_40pct", 1'b0, 3, 8192, 2048, 0, 4, 1518);
    if (IS_EDGE) begin
      add("queue_50pct", 1'b1, 4 * QPP + 3, 10240, 4096, 0, 4, 1518);
      add("port_5pct", 1'b0, 5, 1024, 1024, 24, 1, 128);
    end
    foreach (lbl[s]) begin
      int p;
      p = is_q[s] ? idx[s] / QPP : idx[s];
      if (is_q[s]) begin
        set_port(p, 1'b0, 4, ovh[s], 0, 0);
        set_queue(idx[s], 1'b0, 1'b1, 1, rate[s], burst[s]);
        env.fill[idx[s]] = 4;
        env.len_kind[idx[s]] = kind[s];
      end else begin
        set_port(p, 1'b1, 4, ovh[s], rate[s], burst[s]);
        for (int i = 0; i < 2; i++) begin
          env.fill[p*QPP+i] = 4;
          env.len_kind[p*QPP+i] = kind[s];
        end
      end
    end
    env.ticks(30000);
    env.clear_window();
    env.meas_on = 1'b1;
    for (longint k = 0; k < cycles; k += 1000) begin
      env.ticks(1000);
      if (k % 100000 == 0) random_read();
    end
    env.meas_on = 1'b0;
    env.ticks(10);
    foreach (lbl[s]) begin
      longint c;
      real    rw;
      real    err;
      real    bound;
      int     p;
      p   = is_q[s] ? idx[s] / QPP : idx[s];
      c   = is_q[s] ? env.win_chg[idx[s]] : env.win_pchg[p];
      rw  = real'(rate[s]) / 4096.0 * real'(cycles);
      err = (real'(c) - rw) / rw;
      if (err < 0.0) err = -err;
      bound = real'(burst[s]) + 2.0 * real'(maxl[s] + ovh[s]) +
          real'(rate[s]) / 4096.0 * real'(NP + 8);
      $write("shaper %s: rate %0d units, burst %0d, overhead %0d: %0d bytes charged in %0d",
             lbl[s], rate[s], burst[s], ovh[s], c, cycles);
      $display(" cycles, programmed %0.1f, chapter bound %0.1f bytes (%0.3f %% of R x W)", rw,
               bound, bound / rw * 100.0);
      $display("MEASURE shaper_%s_rate_error = %0d basis_points", lbl[s],
               longint'(err * 1.0e4 + 0.5));
      require(err <= 0.01, $sformatf("shaper %s within 1 %% of the programmed rate", lbl[s]));
      require((err * rw) <= bound, $sformatf("shaper %s within the chapter's bound", lbl[s]));
      require(bound <= 0.01 * rw, $sformatf("window of shaper %s long enough for 1 %%", lbl[s]));
    end
  endtask
endclass : ita_sch_test_shaper
