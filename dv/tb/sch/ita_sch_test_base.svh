// ita_sch_test_base: base of the scheduler tests: start-up (reset), configuration helpers
// through table access, reads of every entry (each compared with the model by the
// environment), the common end of a run (drain, figures) and the per-cycle hook.
virtual class ita_sch_test_base;
  ita_sch_env env;
  string      name;
  longint     cycles;
  int         frames;

  function new(string name, ita_sch_env env);
    this.name = name;
    this.env  = env;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("frames=%d", frames)) frames = 20000;
  endfunction

  pure virtual task body();

  // Called by the environment in every cycle before the queue manager's occupancy is
  // updated: req is the request on the output in cycle c.
  virtual function void on_cycle(longint c, deq_req_t req);
  endfunction

  task run();
    env.test = this;
    env.do_reset(8);
    body();
    shapers_off();
    env.drain(400000);
    read_everything();
    env.report();
  endtask

  function void require(bit cond, string what);
    if (!cond) env.error({name, ": requirement not met: ", what});
  endfunction

  function logic [127:0] queue_cfg(bit dwrr, bit en, int w, longint rate, longint burst);
    logic [127:0] d;
    d = '0;
    d[0] = dwrr;
    d[1] = en;
    d[15:8] = 8'(w);
    d[32+:20] = 20'(rate);
    d[64+:20] = 20'(burst);
    return d;
  endfunction

  function logic [127:0] port_cfg(bit en, int qs, int ovh, longint rate, longint burst);
    logic [127:0] d;
    d = '0;
    d[0] = en;
    d[10:8] = 3'(qs);
    d[21:16] = 6'(ovh);
    d[32+:20] = 20'(rate);
    d[64+:20] = 20'(burst);
    return d;
  endfunction

  task set_queue(int g, bit dwrr, bit en, int w, longint rate, longint burst);
    env.ta_write(TBL_SCH_QUEUE, g, queue_cfg(dwrr, en, w, rate, burst));
  endtask

  task set_port(int p, bit en, int qs, int ovh, longint rate, longint burst);
    env.ta_write(TBL_SCH_PORT, p, port_cfg(en, qs, ovh, rate, burst));
  endtask

  // Every shaper off, configuration otherwise kept (before the drain).
  task shapers_off();
    for (int g = 0; g < TQ; g++) begin
      if (env.model.q_en[g])
        set_queue(g, env.model.q_dwrr[g], 1'b0, env.model.q_w[g], env.model.q_rate[g],
                  env.model.q_burst[g]);
    end
    for (int p = 0; p < NP; p++) begin
      if (env.model.p_en[p])
        set_port(p, 1'b0, env.model.p_qs[p], env.model.p_ovh[p], env.model.p_rate[p],
                 env.model.p_burst[p]);
    end
  endtask

  // Reads of every configuration and state entry, back to back.
  task read_everything();
    logic [127:0] d;
    for (int g = 0; g < TQ; g++) env.ta_push(TBL_SCH_QUEUE, g, 1'b0, '0);
    for (int p = 0; p < NP; p++) env.ta_push(TBL_SCH_PORT, p, 1'b0, '0);
    for (int g = 0; g < TQ; g++) env.ta_push(TBL_SCH_STATE, g, 1'b0, '0);
    for (int p = 0; p < NP; p++) env.ta_push(TBL_SCH_STATE, SPEC_STATE_PORT + p, 1'b0, '0);
    while (env.ta_q.size() > 0) env.tick();
    env.ticks(2);
  endtask

  // A random read of a configuration or state entry (issued, checked when it answers).
  function void random_read();
    int r;
    r = $urandom_range(0, 3);
    case (r)
      0: env.ta_push(TBL_SCH_QUEUE, $urandom_range(0, TQ - 1), 1'b0, '0);
      1: env.ta_push(TBL_SCH_PORT, $urandom_range(0, NP - 1), 1'b0, '0);
      2: env.ta_push(TBL_SCH_STATE, $urandom_range(0, TQ - 1), 1'b0, '0);
      default: env.ta_push(TBL_SCH_STATE, SPEC_STATE_PORT + $urandom_range(0, NP - 1), 1'b0, '0);
    endcase
  endfunction

  // A random legal configuration write (queue or port).
  function void random_write(bit shapers);
    if ($urandom_range(0, 1) == 0) begin
      env.ta_push(TBL_SCH_QUEUE, $urandom_range(0, TQ - 1), 1'b1, queue_cfg(
                  1'($urandom),
                  shapers && ($urandom_range(
                      0, 3
                  ) == 0),
                  $urandom_range(
                      1, 255
                  ),
                  rand_rate(),
                  rand_burst()
                  ));
    end else begin
      env.ta_push(TBL_SCH_PORT, $urandom_range(0, NP - 1), 1'b1, port_cfg(
                  shapers && ($urandom_range(
                      0, 3
                  ) == 0),
                  $urandom_range(
                      0, 7
                  ),
                  $urandom_range(
                      0, 63
                  ),
                  rand_rate(),
                  rand_burst()
                  ));
    end
  endfunction

  function longint rand_rate();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(0, 400);
      1: return $urandom_range(0, SPEC_LINE_RATE);
      2: return $urandom_range(0, (1 << SPEC_RATE_W) - 1);
      default: return 205;
    endcase
  endfunction

  function longint rand_burst();
    case ($urandom_range(
        0, 2
    ))
      0: return $urandom_range(0, 200);
      1: return $urandom_range(0, 4000);
      default: return $urandom_range(0, (1 << SPEC_BURST_W) - 1);
    endcase
  endfunction

  // Random arrivals on every queue at a mean of load per mille per cycle.
  function void random_load(int lo, int hi);
    for (int g = 0; g < TQ; g++) begin
      env.load[g] = $urandom_range(lo, hi) * 4 / QPP;
      env.len_kind[g] = 0;
    end
  endfunction
endclass : ita_sch_test_base
