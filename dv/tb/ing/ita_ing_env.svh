// ita_ing_env: environment of the aggregator testbench: one receive-MAC model per port, the
// CPU inject model, the core-bus monitor with the packer and rate checks, the event monitor,
// the core-bus ready generator, the table-access agent and the scoreboard, and the reset
// domains (MAC ports, control clock, core clock) with the minimum reset length of the
// integration chapter. Core-clock signals are sampled at the falling edge of the core clock.
class ita_ing_env;
  virtual ita_tb_ing_mac_if vmac[$];
  virtual ita_tb_ing_inj_if vinj;
  virtual ita_tb_ing_cfg_if vcfg;
  virtual ita_core_bus_if vcore;
  virtual ita_tb_ing_ta_if vta;
  int unsigned nports;
  int unsigned nbytes;
  int unsigned lanes;
  int unsigned nqueues;
  int unsigned rows_per_port;  // rows of each MAC port's packet FIFO
  int unsigned max_frame;  // the configuration's largest frame
  bit is_edge;
  ita_mac_drv mac[$];
  ita_inj_drv inj;
  ita_core_bus_mon mon;
  ita_ing_sb sb;
  ita_ing_ta ta;
  // Clock periods in ps (set by the testbench top): core, port 0 (port p: rx_ps + 3 * p),
  // control.
  int unsigned core_ps = 1600;
  int unsigned rx_ps = 2560;
  int unsigned ctrl_ps = 5000;

  // Core-bus ready: rdy_pct percent of the cycles in bursts of up to stall_max cycles low;
  // hold_rdy_low blocks the bus; rdy_force >= 0 (plusarg) overrides rdy_pct.
  int unsigned rdy_pct = 100;
  int unsigned stall_max = 1;
  int rdy_force = -1;
  bit hold_rdy_low = 0;
  bit in_reset = 0;  // a core reset is being applied: outputs are not checked
  // Packer and rate statistics
  int unsigned n_words = 0;
  int unsigned n_shared = 0;
  int unsigned n_starts = 0;
  int unsigned n_packed = 0;  // starts on the lane right after the previous end
  int unsigned n_gaps = 0;  // ready cycles without a word while a frame was waiting
  int unsigned n_wait_cycles = 0;  // ready cycles with a frame waiting
  longint t_first_word = -1;
  longint t_last_word = -1;
  bit rec_gaps = 0;  // count every ready cycle without a word (packer test window)
  int unsigned n_idle_ready = 0;  // ready cycles without a word while rec_gaps
  // A frame is waiting from the cycle given by frame_due() until its first word is out; a
  // ready cycle without a word while two sources have a frame waiting, or inside a frame, is
  // a gap (see ita_ing_test_linerate, ita_ing_test_packer).
  longint wait_from[$];  // per frame in flight, in order of last beats: cycle it is waiting
  int unsigned wait_src[$];
  int unsigned out_count[ita_cfg_pkg::MAX_PORTS+1];  // first words out per source
  int unsigned due_count[ita_cfg_pkg::MAX_PORTS+1];  // frames due per source
  int unsigned end_count[ita_cfg_pkg::MAX_PORTS+1];  // frames whose last word is out
  int unsigned end_rows[ita_cfg_pkg::MAX_PORTS+1];  // ... and their FIFO rows
  bit track_wait = 0;
  local longint last_end_t = -1;
  local int unsigned last_end_lane;

  function new(int unsigned nports, int unsigned nbytes, int unsigned nqueues, bit is_edge,
               virtual ita_tb_ing_inj_if vinj, virtual ita_tb_ing_cfg_if vcfg,
               virtual ita_core_bus_if vcore, virtual ita_tb_ing_ta_if vta);
    this.nports = nports;
    this.nbytes = nbytes;
    this.lanes = nbytes / 8;
    this.nqueues = nqueues;
    this.is_edge = is_edge;
    this.rows_per_port = 0;
    this.vinj = vinj;
    this.vcfg = vcfg;
    this.vcore = vcore;
    this.vta = vta;
    inj = new(vinj);
    inj.vcore = vcore;
    mon = new(vcore, nbytes, "ing output");
    mon.keep_words = 1;
    sb = new(nports);
    sb.nbytes = nbytes;
    ta = new(vta, this, sb, nports);
    foreach (out_count[i]) begin
      out_count[i] = 0;
      due_count[i] = 0;
      end_count[i] = 0;
      end_rows[i]  = 0;
    end
  endfunction

  function void add_port(virtual ita_tb_ing_mac_if v);
    ita_mac_drv d;
    d = new(v, vmac.size());
    d.vcore = vcore;
    vmac.push_back(v);
    mac.push_back(d);
  endfunction

  task start();
    foreach (mac[p]) mac[p].idle();
    inj.idle();
    ta.idle();
    vcore.rdy <= 1'b0;
    fork
      ta.run();
      mon.run();
      check_words();
      watch_events();
      gen_ready();
      watch_rate();
    join_none
  endtask

  task gen_ready();
    forever begin
      @(posedge vcore.clk);
      if (rdy_force >= 0) rdy_pct = rdy_force;
      if (hold_rdy_low) begin
        vcore.rdy <= 1'b0;
      end else if (rdy_pct >= 100 || $urandom_range(0, 99) < rdy_pct) begin
        vcore.rdy <= 1'b1;
      end else begin
        int unsigned n = $urandom_range(1, stall_max);
        vcore.rdy <= 1'b0;
        repeat (n - 1) @(posedge vcore.clk);
      end
    end
  endtask

  task watch_events();
    forever begin
      @(negedge vcfg.clk);
      if (vcfg.rst_n !== 1'b1 || in_reset) continue;
      if (vcfg.evt_rx.vld === 1'b1) begin
        if (vcfg.evt_rx.idx <= nports) begin
          sb.got_rx[vcfg.evt_rx.idx]++;
          sb.got_rx_bytes[vcfg.evt_rx.idx] += vcfg.evt_rx.bytes;
        end else sb.error($sformatf("receive event index %0d", vcfg.evt_rx.idx));
      end else if (vcfg.evt_rx.vld !== 1'b0) sb.error("receive event valid unknown");
      if (vcfg.evt_drop.vld === 1'b1) begin
        if (vcfg.evt_drop.idx < 64 && vcfg.evt_drop.idx != 0) begin
          sb.got_drop[vcfg.evt_drop.idx] += vcfg.evt_drop.pkts;
          sb.got_drop_bytes[vcfg.evt_drop.idx] += vcfg.evt_drop.bytes;
        end else sb.error($sformatf("drop event with reason %0d", vcfg.evt_drop.idx));
      end else if (vcfg.evt_drop.vld !== 1'b0) sb.error("drop event valid unknown");
      if (vcfg.irq_drop !== (vcfg.evt_drop.vld === 1'b1))
        sb.error($sformatf(
                 "drop interrupt %b with drop event valid %b", vcfg.irq_drop, vcfg.evt_drop.vld));
    end
  endtask

  // A frame whose last beat went in: from cycle t on it waits for the core bus.
  function void frame_due(int unsigned src, longint t);
    if (!track_wait) return;
    wait_from.push_back(t);
    wait_src.push_back(src);
  endfunction

  // Rate check: in a cycle with the bus ready and a frame waiting, a word must go out.
  task watch_rate();
    forever begin
      @(negedge vcore.clk);
      if (in_reset || vcfg.rst_n !== 1'b1) continue;
      if (rec_gaps && vcore.rdy === 1'b1 && vcore.vld !== 1'b1) n_idle_ready++;
      if (!track_wait) continue;
      // frames whose wait has begun
      while (wait_from.size() > 0 && wait_from[0] <= vcore.cyc) begin
        void'(wait_from.pop_front());
        due_count[wait_src.pop_front()]++;
      end
      begin
        int unsigned nwait;
        nwait = 0;
        for (int unsigned s = 0; s <= nports; s++) if (due_count[s] > out_count[s]) nwait++;
        // Two sources waiting, or a frame in progress: the core side must issue a word (one
        // pick per cycle over all sources; a source at most every second cycle; a committed
        // frame's rows are all in its FIFO).
        if ((nwait >= 2 || mon.frame_open()) && vcore.rdy === 1'b1) begin
          n_wait_cycles++;
          if (vcore.vld !== 1'b1) begin
            n_gaps++;
            if (n_gaps <= 5)
              $display(
                  "ing env: cycle %0d: no word while frames waited and the bus was ready", vcore.cyc
              );
          end
        end
      end
    end
  endtask

  // Packer rules on every word; frames to the scoreboard.
  task check_words();
    forever begin
      @(negedge vcore.clk);
      #1;
      while (mon.words.size() > 0) begin
        ita_core_word w;
        w = mon.words.pop_front();
        n_words++;
        if (t_first_word < 0) t_first_word = w.t;
        t_last_word = w.t;
        if (w.ctl.sop) begin
          n_starts++;
          if (w.ctl.sop_lane < lanes) out_count[w.ctl.meta.src_port%(nports+1)]++;
          if (w.ctl.eop && int'(w.ctl.eop_byte) < 8 * int'(w.ctl.sop_lane)) begin
            n_shared++;
            if (w.ctl.sop_lane == int'(w.ctl.eop_byte) / 8 + 1) n_packed++;
          end else if (last_end_t >= 0 && w.t == last_end_t + 1 && last_end_lane == lanes - 1
                       && w.ctl.sop_lane == 0) begin
            n_packed++;
          end else if (track_wait) begin
            $display(
                "ing env: cycle %0d: source %0d starts at lane %0d, last end: cycle %0d lane %0d",
                w.t, w.ctl.meta.src_port, w.ctl.sop_lane, last_end_t, last_end_lane);
          end
        end
        if (w.ctl.eop) begin
          last_end_t = w.t;
          last_end_lane = int'(w.ctl.eop_byte) / 8;
        end
      end
      while (mon.frames.size() > 0) begin
        ita_frame g;
        g = mon.frames.pop_front();
        if (g.meta.src_port <= nports) begin
          end_count[g.meta.src_port]++;
          end_rows[g.meta.src_port] += (g.len() + nbytes - 1) / nbytes;
        end
        sb.frame_out(g);
      end
      if (mon.n_err != 0) begin
        sb.error("core-bus protocol error (see above)");
        mon.n_err = 0;
      end
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Reset domains: d < nports is MAC port d (rx_clk[d]), d == nports the control clock (the
  // inject port), d == nports + 1 the core clock. A reset is changed right after a rising
  // edge of its own clock (the unit takes its resets synchronized) and held low for at least
  // two cycles of the block's slowest clock (integration chapter, "Resets").
  // -------------------------------------------------------------------------------------------
  function int unsigned dom_ps(int unsigned d);
    if (d < nports) return rx_ps + 3 * d;
    if (d == nports) return ctrl_ps;
    return core_ps;
  endfunction

  function string dom_name(int unsigned d);
    if (d < nports) return $sformatf("port %0d", d);
    if (d == nports) return "control (inject port)";
    return "core";
  endfunction

  // The minimum reset length in ps: two cycles of the slowest clock.
  function int unsigned min_rst_ps();
    int unsigned m;
    m = (core_ps > ctrl_ps) ? core_ps : ctrl_ps;
    for (int unsigned p = 0; p < nports; p++) if (rx_ps + 3 * p > m) m = rx_ps + 3 * p;
    return 2 * m;
  endfunction

  // Cycles of domain d's own clock that cover the minimum reset length.
  function int unsigned min_rst_cycles(int unsigned d);
    return (min_rst_ps() + dom_ps(d) - 1) / dom_ps(d);
  endfunction

  task automatic dom_edge(int unsigned d);
    if (d < nports) @(posedge vmac[d].clk);
    else if (d == nports) @(posedge vinj.clk);
    else @(posedge vcfg.clk);
  endtask

  task automatic dom_drive(int unsigned d, bit v);
    if (d < nports) vmac[d].rst_n <= v;
    else if (d == nports) vinj.rst_n <= v;
    else vcfg.rst_n <= v;
  endtask

  // Wait until every expected frame came out (at most max_cycles), then some more cycles.
  task drain(int unsigned max_cycles);
    int unsigned n = 0;
    while (!sb.drained() && n < max_cycles) begin
      @(posedge vcore.clk);
      n++;
    end
    repeat (2000) @(posedge vcore.clk);
  endtask

  function void report();
    $display("ing env: %0d frames, %0d words, %0d starts, %0d shared words, %0d packed starts",
             sb.n_frames, n_words, n_starts, n_shared, n_packed);
    foreach (mac[p])
    $display("ing env: port %0d sent %0d frames in %0d beats", p, mac[p].n_sent, mac[p].n_beats);
    $display("ing env: %0d injected frames sent", inj.n_sent);
    foreach (sb.got_drop[r]) begin
      if (sb.got_drop[r] != 0)
        $display(
            "ing env: %0d drop events with reason %0d (%s)", sb.got_drop[r], r, drop_reason_e'(r)
        );
    end
    if (track_wait)
      $display(
          "ing env: %0d ready cycles with a frame waiting, %0d of them without a word",
          n_wait_cycles,
          n_gaps
      );
  endfunction
endclass : ita_ing_env
