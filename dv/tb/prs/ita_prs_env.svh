// ita_prs_env: environment of the parser testbench: the core-bus driver on the parser input,
// the monitor on its word output, the result monitor, the buffer-manager model that returns
// descriptor credits (i_res_credit), the lookup-path model that raises the result hold
// (i_res_hold), the output ready generator, the scoreboard, coverage, and reset under
// traffic. Every handshake and result is sampled at the falling edge of the core clock.
class ita_prs_env;
  virtual ita_core_bus_if vin;
  virtual ita_core_bus_if vout;
  virtual ita_prs_res_if vres;
  virtual ita_tb_prs_rst_if vrst;
  virtual ita_tb_prs_probe_if vprb;
  int unsigned nbytes;
  int unsigned lanes;
  bit is_edge;  // the main configuration (targets apply)
  ita_core_bus_drv drv;
  ita_core_bus_mon mon;
  ita_prs_sb sb;
  ita_prs_cov cov;

  // Output ready: rdy_pct percent of the cycles, in stall bursts of up to stall_max cycles.
  int unsigned rdy_pct = 100;
  int unsigned stall_max = 1;
  // Credit return: each result's credit comes back credit_dmin..credit_dmax cycles later;
  // with wh_pct > 0 the model withholds all credits for bursts of up to wh_max cycles.
  int unsigned credit_dmin = 1;
  int unsigned credit_dmax = 1;
  int unsigned wh_pct = 0;
  int unsigned wh_max = 1;
  // Result hold: raised hold_pct percent of the cycles, for 1..hold_max cycles.
  int unsigned hold_pct = 0;
  int unsigned hold_max = 1;
  int credits;  // credits the parser holds, as the model counts them
  int unsigned n_credit_ret = 0;
  int unsigned n_no_credit = 0;  // results that used the last credit
  int unsigned n_hold = 0;  // cycles with the hold raised
  int unsigned n_hold_wait = 0;  // hold cycles while a frame's result was due
  bit in_reset = 0;
  // Cycles in which each stage raised its collision output (probe), out of reset. A pass that
  // waits (result hold, a collision further down) keeps it high for more than one cycle, so a
  // stage's count is at least the number of collisions it served.
  int unsigned coll_cyc[ita_prs_cov::NSTAGES];
  longint ret_at[$];  // cycle at which each held credit may return
  longint res_t[$];  // cycle of each result
  bit rdy_low[longint];  // cycles with the output not ready

  function new(virtual ita_core_bus_if vin, virtual ita_core_bus_if vout,
               virtual ita_prs_res_if vres, virtual ita_tb_prs_rst_if vrst,
               virtual ita_tb_prs_probe_if vprb, int unsigned nbytes, bit is_edge);
    this.vin = vin;
    this.vout = vout;
    this.vres = vres;
    this.vrst = vrst;
    this.vprb = vprb;
    this.nbytes = nbytes;
    this.lanes = nbytes / 8;
    this.is_edge = is_edge;
    drv = new(vin, nbytes);
    mon = new(vout, nbytes, "prs output");
    mon.keep_words = 1;
    sb = new(drv, nbytes);
    cov = new(nbytes);
    credits = DESC_CREDITS;
    foreach (coll_cyc[k]) coll_cyc[k] = 0;
  endfunction

  task start();
    vres.res_credit <= 1'b0;
    vres.res_hold <= 1'b0;
    vout.rdy <= 1'b0;
    drv.idle();
    fork
      mon.run();
      check_words();
      watch_results();
      gen_ready();
      gen_hold();
      return_credits();
      check_reset_outputs();
      watch_rdy();
      watch_coll();
    join_none
  endtask

  // Output words, compared after the falling edge at which the monitor took them.
  task check_words();
    forever begin
      @(negedge vout.clk);
      #1;
      while (mon.words.size() > 0) sb.word_out(mon.words.pop_front());
      if (mon.n_err != 0) begin
        sb.error("protocol error on the parser output (see above)");
        mon.n_err = 0;
      end
    end
  endtask

  task watch_results();
    forever begin
      @(negedge vres.clk);
      if (in_reset || vrst.rst_n !== 1'b1) continue;
      if (vres.irq_malformed !== (vres.res_vld === 1'b1 && vres.res.malformed === 1'b1))
        sb.error($sformatf(
                 "malformed interrupt %b with result valid %b, malformed %b",
                 vres.irq_malformed,
                 vres.res_vld,
                 vres.res.malformed
                 ));
      if (vres.res_hold === 1'b1) begin
        n_hold++;
        if (drv.started.size() > 0) n_hold_wait++;
      end
      if (vres.res_vld === 1'b1) begin
        longint t;
        t = vin.cyc;
        if (vres.res_hold === 1'b1) sb.error("result issued in a cycle with the result hold");
        if (credits <= 0) sb.error("result issued without a descriptor credit");
        credits--;
        if (credits == 0) n_no_credit++;
        res_t.push_back(t);
        ret_at.push_back(t + $urandom_range(credit_dmin, credit_dmax));
        sb.result_out(vres.res, t);
      end else if (vres.res_vld !== 1'b0) begin
        sb.error("result valid unknown");
      end
      // a credit returned in this cycle counts from the next one
      if (vres.res_credit === 1'b1) credits++;
    end
  endtask

  task gen_ready();
    forever begin
      @(posedge vout.clk);
      if (rdy_pct >= 100) begin
        vout.rdy <= 1'b1;
      end else if ($urandom_range(0, 99) < rdy_pct) begin
        vout.rdy <= 1'b1;
      end else begin
        int unsigned n = $urandom_range(1, stall_max);
        vout.rdy <= 1'b0;
        repeat (n - 1) @(posedge vout.clk);
      end
    end
  endtask

  task gen_hold();
    forever begin
      @(posedge vres.clk);
      if (hold_pct != 0 && !in_reset && $urandom_range(0, 99) < hold_pct) begin
        int unsigned n = $urandom_range(1, hold_max);
        vres.res_hold <= 1'b1;
        repeat (n - 1) @(posedge vres.clk);
      end else begin
        vres.res_hold <= 1'b0;
      end
    end
  endtask

  // Credits return at most one per cycle, each at least credit_dmin cycles after its result.
  task return_credits();
    forever begin
      @(posedge vres.clk);
      vres.res_credit <= 1'b0;
      if (in_reset) continue;
      if (wh_pct != 0 && $urandom_range(0, 99) < wh_pct) begin
        int unsigned n = $urandom_range(1, wh_max);
        repeat (n) @(posedge vres.clk);
        vres.res_credit <= 1'b0;
        continue;
      end
      // the result recorded at the falling edge of cycle t may return at cycle t + d
      if (ret_at.size() > 0 && ret_at[0] <= vin.cyc) begin
        void'(ret_at.pop_front());
        vres.res_credit <= 1'b1;
        n_credit_ret++;
      end
    end
  endtask

  // While reset is held, the parser presents no word and no result.
  task check_reset_outputs();
    bit was_low = 0;
    forever begin
      @(negedge vout.clk);
      if (was_low && vrst.rst_n === 1'b0) begin
        if (vout.vld !== 1'b0) sb.error("output word valid during reset");
        if (vres.res_vld !== 1'b0) sb.error("result valid during reset");
      end
      was_low = (vrst.rst_n === 1'b0);
    end
  endtask

  task watch_rdy();
    forever begin
      @(negedge vout.clk);
      if (vout.rdy !== 1'b1) rdy_low[vin.cyc] = 1;
    end
  endtask

  task watch_coll();
    forever begin
      @(negedge vprb.clk);
      if (in_reset || vrst.rst_n !== 1'b1) continue;
      for (int unsigned k = 0; k < ita_prs_cov::NSTAGES; k++) begin
        if (vprb.coll[k] === 1'b1) coll_cyc[k]++;
        else if (vprb.coll[k] !== 1'b0)
          sb.error($sformatf("collision output of stage %0d unknown", k));
      end
    end
  endtask

  // Output back-pressure while a word taken at cycle t can be in the parse pipeline.
  function bit bp_near(longint t);
    for (longint c = t; c <= t + 10; c++) if (rdy_low.exists(c)) return 1;
    return 0;
  endfunction

  // Coverage of the frames checked so far (called at the end of a run).
  function void sample_coverage();
    ita_frame prev;
    prev = null;
    foreach (sb.done[i]) begin
      ita_frame f;
      bit sh;
      f  = sb.done[i];
      sh = (prev != null) && ((prev.abs_start + prev.len() - 1) / nbytes == f.abs_start / nbytes);
      cov.sample_frame(f, sh);
      if (sh) cov.sample_pair(prev, f, bp_near(longint'(f.t_first)));
      prev = f;
    end
  endfunction

  // Reset the parser for n cycles, from the rising edge after the current time step (called
  // right after a rising edge, with the driver stopped); whatever was in flight is forgotten.
  task reset(int unsigned n);
    in_reset = 1;
    mon.stop = 1;
    vrst.rst_n <= 1'b0;
    drv.idle();
    vres.res_credit <= 1'b0;
    vres.res_hold   <= 1'b0;
    repeat (n) @(posedge vin.clk);
    drv.flush();
    sb.flush();
    mon.reset();
    mon.words.delete();
    ret_at.delete();
    credits   = DESC_CREDITS;
    drv.abort = 0;
    drv.idle();
    vrst.rst_n <= 1'b1;
    @(posedge vin.clk);
    mon.stop = 0;
    in_reset = 0;
  endtask

  // Wait until every word and result has come out, at most max_cycles.
  task drain(int unsigned max_cycles);
    int unsigned n = 0;
    while (!sb.drained() && n < max_cycles) begin
      @(posedge vin.clk);
      n++;
    end
    repeat (4) @(posedge vin.clk);
    if (!sb.drained()) begin
      sb.error($sformatf(
               "not drained after %0d cycles: %0d words and %0d results missing",
               max_cycles,
               drv.sent.size(),
               drv.started.size()
               ));
    end
  endtask

  function void report();
    $display("prs env: %0d words, %0d shared words, %0d results, %0d credits returned", sb.n_words,
             drv.n_shared, sb.n_results, n_credit_ret);
    $display("prs env: %0d input stall cycles, %0d malformed results, %0d times out of credits",
             drv.n_stall, sb.n_malformed, n_no_credit);
    $display("prs env: %0d result-hold cycles, %0d of them with a frame in flight", n_hold,
             n_hold_wait);
    $display("prs env: cycles with a stage's collision output high (probe): %s",
             ita_prs_cov::by_stage(coll_cyc));
  endfunction
endclass : ita_prs_env
