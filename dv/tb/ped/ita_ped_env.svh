// ita_ped_env: the dispatcher environment: buffer, scheduler, table-access and MAC models,
// the scoreboard, and the loops that run them.
//
// Core loop, on each falling edge of the core clock: sample the unit's outputs of the cycle
// (read requests, credit pulses, events, pause levels, the underrun interrupt, table
// responses), then drive its inputs for the cycle (dequeue response, read response, transmit
// enables, merge busy, table request). Each MAC model runs on the falling edges of its own
// clock. Tests run on rising edges and change only queues and knobs. Also: resets of every
// domain, quiet outputs during a core reset, the pause crossing (o_pause takes i_tx_pause's
// new level 2 to 3 core cycles after the change, the chapter's figure, counted in core rising
// edges), drain, the end-of-run checks, watchdogs and the summary.
class ita_ped_env;
  virtual ita_tb_ped_if vif;
  virtual ita_tb_ped_mac_if mvif[NP];
  ita_ped_bm bm;
  ita_ped_sched sched;
  ita_ped_sb sb;
  ita_ped_ta ta;
  ita_ped_mac mac[NP];
  int unsigned core_ps;
  longint max_cycles = 3_000_000;
  longint stall_limit = 40000;  // core cycles without progress while frames wait
  int unsigned errors = 0;
  // Knobs
  int unsigned busy_pct = 0;  // i_evt_drop_busy
  int unsigned en_toggle_pct = 0;  // chance per 1000 cycles that an enabled port is disabled
  int unsigned en_back_pct = 0;  // ... that a disabled one is enabled (0: as en_toggle_pct)
  logic [MAX_PORTS-1:0] tx_en = '1;
  // State
  local int unsigned rst_cycles = 0;
  local logic [MAX_PORTS:0] pause_prev = '0;
  longint t_core_release = 0;
  bit init_seen = 0;  // o_init_done rose after the last core reset
  int init_lo = 1000;  // core reset release to o_init_done, cycles
  int init_hi = -1;
  int unsigned n_init = 0;
  // Statistics
  int unsigned n_core_resets = 0;
  int unsigned n_pause_changes = 0;
  int unsigned n_en_flips = 0;
  int unsigned pause_lat_max_ps = 0;
  int unsigned pause_cyc_min = 1000;  // i_tx_pause to o_pause, core cycles
  int unsigned pause_cyc_max = 0;
  // i_tx_pause to o_pause (dispatcher chapter, Pipeline and latency: 2 to 3 core cycles, the
  // two-flop synchronizer). An input that changes between two core rising edges is sampled
  // first by the next one: that edge is cycle 1 of the count, as a registered output one
  // cycle after an input changes at the first edge after it. So o_pause must take the new
  // level at the second or third core rising edge after the change.
  localparam int unsigned PAUSE_MIN = 2;
  localparam int unsigned PAUSE_MAX = 3;

  function new(virtual ita_tb_ped_if vif, virtual ita_tb_ped_mac_if mvif[NP], int unsigned core_ps,
               int unsigned tx_ps[NM], int unsigned ctrl_ps);
    this.vif               = vif;
    this.mvif              = mvif;
    this.core_ps           = core_ps;
    bm                     = new(vif, CFG.NCELLS);
    sched                  = new(vif);
    sb                     = new(vif);
    ta                     = new(vif);
    bm.sb                  = sb;
    sched.bm               = bm;
    sched.ta               = ta;
    ta.sched               = sched;
    ta.sb                  = sb;
    ita_ped_frame::nh_used = ta.nh_used;
    vif.router_mac         = mac_t'({$urandom, $urandom});
    sched.sb               = sb;
    sb.core_ps             = core_ps;
    sb.ts_base             = ts_t'($urandom);
    foreach (mac[p]) begin
      mac[p]           = new(mvif[p], vif, p);
      mac[p].sb        = sb;
      mac[p].period_ps = (p < int'(NM)) ? tx_ps[p] : ctrl_ps;
      sb.tx_ps[p]      = mac[p].period_ps;
      mvif[p].rst_n    = 1'b0;
      mvif[p].tready   = 1'b0;
      mvif[p].pause    = 1'b0;
    end
    vif.rst_n = 1'b0;
    drive_idle();
  endfunction

  // "match" or "MISMATCH" (a function keeps the string unpadded).
  static function string verdict(bit ok);
    if (ok) return "match";
    return "MISMATCH";
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", vif.cyc, msg);
  endfunction

  function int unsigned mac_errors();
    int unsigned n;
    n = 0;
    foreach (mac[p]) n += mac[p].errors;
    return n;
  endfunction

  function int unsigned total_errors();
    return errors + sb.errors + bm.errors + sched.errors + ta.errors + mac_errors();
  endfunction

  local function void drive_idle();
    deq_rsp_t     r;
    cell_rd_rsp_t g;
    r = '0;
    g = '0;
    vif.deq_rsp       <= r;
    vif.rd_rsp        <= g;
    vif.rd_hold       <= 1'b0;
    vif.evt_drop_busy <= 1'b0;
    vif.tx_enable     <= tx_en;
    vif.ta_req        <= '0;
    vif.ts            <= ts_t'(sb.ts_base + ts_t'(vif.cyc));
  endfunction

  task start();
    fork
      core_loop();
    join_none
    for (int p = 0; p < int'(NP); p++) begin
      automatic int q = p;
      fork
        mac_loop(q);
      join_none
    end
  endtask

  local task mac_loop(int p);
    forever begin
      @(negedge mvif[p].clk);
      mac[p].step();
    end
  endtask

  // Outputs that stay quiet from the second cycle of a core reset on.
  local function void check_quiet();
    if (vif.rd_req.vld || (vif.credit_ret != '0) || vif.evt_tx.vld || vif.evt_drop.vld ||
        vif.ta_rsp.vld || vif.irq_underrun) begin
      error("an output pulse during the core reset");
    end
  endfunction

  // Core rising edges after time t_chg up to and including the edge at t_edge.
  local function int unsigned edges_since(longint t_chg, longint t_edge);
    longint d;
    d = t_edge - t_chg;
    if (d <= 0) return 0;
    return int'((d + longint'(core_ps) - 1) / longint'(core_ps));
  endfunction

  // o_pause follows each MAC's pause level 2 to 3 core cycles after it changes.
  local function void check_pause();
    longint t_edge;
    longint lat;
    int unsigned n;
    if (vif.pause[NM] || (vif.pause[MAX_PORTS:NP] != '0)) error("o_pause set for the CPU port");
    if (vif.cyc < t_core_release + 4) begin
      pause_prev = vif.pause;
      return;
    end
    t_edge = $time - core_ps / 2;
    for (int p = 0; p < int'(NM); p++) begin
      n = edges_since(mac[p].t_pause_change, t_edge);
      if (vif.pause[p] != pause_prev[p]) begin
        n_pause_changes++;
        lat = t_edge - mac[p].t_pause_change;
        if (lat > longint'(pause_lat_max_ps)) pause_lat_max_ps = int'(lat);
        if (vif.pause[p] == mac[p].pause_level) begin
          if (n < pause_cyc_min) pause_cyc_min = n;
          if (n > pause_cyc_max) pause_cyc_max = n;
        end
        if ((vif.pause[p] != mac[p].pause_level) || (n < PAUSE_MIN) || (n > PAUSE_MAX)) begin
          error($sformatf(
                "o_pause[%0d] became %0d %0d core cycles (%0d ps) after i_tx_pause became %0d, %s",
                p,
                vif.pause[p],
                n,
                lat,
                mac[p].pause_level,
                $sformatf(
                    "specification %0d to %0d", PAUSE_MIN, PAUSE_MAX
                )
                ));
        end
      end else if ((vif.pause[p] != mac[p].pause_level) && (n >= PAUSE_MAX)) begin
        error($sformatf(
              "o_pause[%0d] still %0d %0d core cycles after i_tx_pause changed, specification %s",
              p,
              vif.pause[p],
              n,
              $sformatf(
                  "%0d to %0d", PAUSE_MIN, PAUSE_MAX
              )
              ));
      end
    end
    pause_prev = vif.pause;
  endfunction

  local task core_loop();
    bit busy;
    forever begin
      @(negedge vif.clk);
      if (vif.cyc > max_cycles) begin
        $display("TEST FAILED: cycle watchdog, %0d cycles", vif.cyc);
        $fatal(1, "cycle watchdog");
      end
      if (!vif.rst_n) begin
        rst_cycles++;
        if (rst_cycles > 1) check_quiet();
        if (rst_cycles > 1 && vif.init_done) error("o_init_done high during the core reset");
        init_seen = 0;
        bm.flush();
        sched.flush();
        ta.flush();
        drive_idle();
        continue;
      end
      if (rst_cycles > 0) begin
        rst_cycles     = 0;
        t_core_release = vif.cyc;
      end
      // Outputs of this cycle
      check_init();
      // The credit pulse of a load comes before the load's first read is seen (a descriptor
      // loaded in cycle t shows its credit and may show its first read in t + 1).
      bm.tick();
      sched.sample_credit();
      bm.sample_req();
      sb.sample_tx();
      ta.sample();
      check_pause();
      if (vif.irq_underrun) error("o_irq_underrun: the unit reports a transmit underrun");
      // Inputs of this cycle
      busy = (busy_pct != 0) && ($urandom_range(0, 99) < busy_pct);
      vif.evt_drop_busy <= busy;
      sb.sample_drop(busy);
      foreach (mac[p]) sb.note_port_reset(p, (mac[p].rst_left > 0) || (mvif[p].rst_n !== 1'b1));
      sb.sample_trc();
      vif.ts <= ts_t'(sb.ts_base + ts_t'(vif.cyc));
      for (int p = 0; p < int'(NM); p++) begin
        int unsigned pct;
        pct = (tx_en[p] || (en_back_pct == 0)) ? en_toggle_pct : en_back_pct;
        if ((en_toggle_pct != 0) && ($urandom_range(0, 999) < pct)) begin
          tx_en[p] = !tx_en[p];
          n_en_flips++;
        end
      end
      vif.tx_enable <= tx_en;
      sb.note_enable(tx_en);
      sched.step();
      bm.drive();
      ta.step();
      if ((sched.pending() != 0 || sb.waiting() != 0) &&
          (vif.cyc - sb.last_progress > stall_limit)) begin
        $display("TEST FAILED: no progress for %0d cycles (%0d frames to dequeue, %0d waiting)",
                 stall_limit, sched.pending(), sb.waiting());
        $fatal(1, "progress watchdog");
      end
    end
  endtask

  // o_init_done rises at the end of the next-hop sweep, NHOPS cycles after the core reset
  // (chapter, Next-hop rewrite half), and stays high. The release cycle is the first with the
  // reset high; up to INIT_SLACK more cycles are accepted for the registers around the sweep.
  localparam int unsigned INIT_SLACK = 3;
  local function void check_init();
    longint d;
    d = vif.cyc - t_core_release;
    if (!init_seen && vif.init_done) begin
      init_seen = 1;
      n_init++;
      if (int'(d) < init_lo) init_lo = int'(d);
      if (int'(d) > init_hi) init_hi = int'(d);
      if (d < CFG.NHOPS || d > CFG.NHOPS + INIT_SLACK) begin
        error($sformatf(
              "o_init_done rose %0d cycles after the core reset, specification %0d", d, CFG.NHOPS));
      end
    end else if (init_seen && !vif.init_done) begin
      error("o_init_done fell without a core reset");
    end else if (!init_seen && d > CFG.NHOPS + INIT_SLACK) begin
      error($sformatf("o_init_done still low %0d cycles after the core reset", d));
      init_seen = 1;
    end
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Reset of the core domain for n cycles (in the middle of traffic: the models forget every
  // frame; the one in progress on each port's stream must still end there, complete or with
  // the abort beat).
  task core_reset(int unsigned n);
    bit prog[NP];
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    foreach (mac[p]) prog[p] = mac[p].core_reset();
    sb.core_reset(prog);
    n_core_resets++;
    wait_cycles(n);
    vif.rst_n <= 1'b1;
    sb.last_progress = vif.cyc;
    // The sweep cleared the table: load the entries the frames use again.
    ta.preload_all();
  endtask

  // Every domain in reset together (start of a run).
  task reset_all(int unsigned n);
    foreach (mac[p]) mac[p].start_reset(4);
    core_reset(n);
    foreach (mac[p]) while (mac[p].rst_left != 0) @(posedge vif.clk);
    wait_cycles(8);
  endtask

  function bit macs_idle();
    foreach (mac[p]) if (!mac[p].idle()) return 0;
    return 1;
  endfunction

  // Wait until every frame handed to the scheduler model is dequeued, read and received.
  task drain(longint limit = 2_000_000);
    longint t0;
    int unsigned quiet;
    t0 = vif.cyc;
    quiet = 0;
    sched.respect_pause = 1;
    foreach (mac[p]) mac[p].pause_on = 0;
    while (quiet < 400) begin
      @(posedge vif.clk);
      if (sched.idle() && bm.idle() && (sb.waiting() == 0) && macs_idle()) quiet++;
      else quiet = 0;
      if (vif.cyc - t0 > limit) begin
        error($sformatf(
              "drain did not finish: %0d to dequeue, %0d waiting, buffer idle %0d",
              sched.pending(),
              sb.waiting(),
              bm.idle()
              ));
        return;
      end
    end
  endtask

  // Every cell back, every credit home, nothing left over.
  function void end_check(string where);
    $display("END CHECK %s: %0d of %0d cells free, credits %s", where,
             bm.free_cells() + bm.ret.size(), CFG.NCELLS, credit_str());
    if (bm.free_cells() + bm.ret.size() != CFG.NCELLS) begin
      error($sformatf("%s: %0d cells not freed", where, CFG.NCELLS - bm.free_cells() - bm.ret.size()
            ));
    end
    foreach (sched.credits[p]) begin
      if (sched.credits[p] != int'(PED_DESC_SLOTS)) begin
        error($sformatf(
              "%s: port %0d holds %0d of %0d credits", where, p, sched.credits[p], PED_DESC_SLOTS));
      end
    end
    sb.final_check();
  endfunction

  function string credit_str();
    string s;
    s = "";
    foreach (sched.credits[p]) s = {s, $sformatf("%0d", sched.credits[p])};
    return s;
  endfunction

  function void report();
    $display("SUMMARY frames dequeued %0d: sent %0d, discarded %0d; received %0d (bad %0d, %s %0d)",
             sb.n_resp, sb.n_exp_sent, sb.n_exp_disc, sb.n_rx, sb.n_bad_rx, "multicast copies",
             sb.n_mcast_rx);
    $write("SUMMARY received per port:");
    foreach (sb.n_rx_port[p]) $write(" %0d", sb.n_rx_port[p]);
    $display("");
    $display("SUMMARY cell reads %0d, frees %0d; transmit events %0d; drop events %0d (held %0d)",
             bm.n_reads, bm.n_frees, sb.n_evt_tx, sb.n_drop_evt, sb.n_drop_held);
    $display("SUMMARY read holds %0d at %0d %% per cycle (%0d while frames were read), %s %0d",
             bm.n_hold, bm.hold_pct, bm.n_hold_busy, "read requests right after a hold",
             bm.n_hold_viol);
    $display("SUMMARY idle-context loads checked %0d, pause changes %0d (max %0d ps), %s %0d",
             sched.n_idle_load, n_pause_changes, pause_lat_max_ps, "cycles held by pause",
             sched.n_pause_hold);
    if (n_pause_changes == 0) begin
      $display("LATENCY i_tx_pause to o_pause: no pause change in this run");
    end else begin
      $display("LATENCY i_tx_pause to o_pause: min %0d max %0d core cycles over %0d, %s: %s",
               pause_cyc_min, pause_cyc_max, n_pause_changes, $sformatf("specification %0d to %0d",
                                                                        PAUSE_MIN, PAUSE_MAX),
               verdict(pause_cyc_min >= PAUSE_MIN && pause_cyc_max <= PAUSE_MAX));
    end
    $display(
        "SUMMARY table access: %0d TBL_PED_NHOP (%0d writes, %0d under traffic, %0d reads, %s), %s",
        ta.n_nhop, ta.n_wr, ta.n_wr_busy, ta.n_rd, $sformatf("index out of range %0d", ta.n_oor),
        $sformatf("%0d other tables", ta.n_other));
    $display("MEASURE ped_ta_read_latency_min = %0d cycles", ta.rd_lat_lo);
    $display("MEASURE ped_ta_read_latency_max = %0d cycles", ta.rd_lat_hi);
    $display("MEASURE ped_init_done_after_reset_max = %0d cycles", init_hi);
    $display("SUMMARY edits: %0d edited frames received", sb.n_edited_rx);
    $display("SUMMARY transmit events: %0d o_evt_tx, %0d of them against the upper bound %s",
             sb.n_evt_tx, sb.n_evt_bound,
             $sformatf("(MAC's last beat to o_evt_tx min %0d max %0d core cycles)", sb.evt_lat_lo,
                       sb.evt_lat_hi));
    $display("SUMMARY aborts: DROP_TX_ABORT_BAD %0d (bad frames received %0d), %s %0d (%s %0d)",
             sb.n_bad_evt, sb.n_bad_rx, "DROP_TX_ABORT_RESET", sb.n_rst_evt,
             "frames lost to port resets", sb.n_lost_port);
    $display("SUMMARY trace records: o_trc_edit %0d (%0d at their exact cycle), o_trc_tx %0d %s",
             sb.n_trc_ed, sb.n_trc_ed_exact, sb.n_trc_tx,
             $sformatf("(sent %0d, bad %0d, port reset %0d, disabled %0d)", sb.n_trc_tx_kind[0],
                       sb.n_trc_tx_kind[1], sb.n_trc_tx_kind[2], sb.n_trc_tx_kind[3]));
    $display("SUMMARY trace records: %0d transmit records required and present, %s %0d",
             sb.n_trc_tx_need, "missing (errors)", sb.n_trc_tx_miss);
    begin
      string ds;
      ds = "";
      foreach (sb.delta_seen[d]) ds = {ds, $sformatf(" %0d", d)};
      $display("SUMMARY length changes seen:%s", ds);
    end
    $write("SUMMARY resets: core %0d (frames in progress %0d: aborted %0d, completed %0d; ",
           n_core_resets, sb.n_owed, sb.n_aborted, sb.n_completed_in_reset);
    $display("next frame's first beat and abort %0d), port %s, lost %0d frames", sb.n_tail_aborted,
             port_resets(), sb.n_lost);
    $write("SUMMARY MAC beats:");
    foreach (mac[p]) $write(" %0d", mac[p].n_beats);
    $display("; underrun cycles %0d", underruns());
    $write("SUMMARY frame starts checked against pause:");
    foreach (mac[p]) $write(" %0d", mac[p].n_start_checked);
    $write("; idle cycles with pause high:");
    foreach (mac[p]) $write(" %0d", mac[p].n_start_paused);
    $display("");
  endfunction

  function string port_resets();
    string s;
    s = "";
    foreach (mac[p]) s = {s, $sformatf("%0d ", mac[p].n_resets)};
    return s;
  endfunction

  function int unsigned underruns();
    int unsigned n;
    n = 0;
    foreach (mac[p]) n += mac[p].n_underrun;
    return n;
  endfunction
endclass : ita_ped_env
