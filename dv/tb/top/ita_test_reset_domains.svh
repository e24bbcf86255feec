// ita_test_reset_domains: resets of single clock domains under traffic, at random times and in
// random order: a MAC port's receive reset, a MAC port's transmit reset, both on two ports at
// once, the control reset and the core reset (the integration chapter, "Resets": any order,
// any time, traffic may run; each reset held at least two cycles of the slowest clock).
//
// Traffic from every MAC port (ita_seq_unicast, no receive idles inside frames) and from the
// CPU inject port (ita_seq_unicast::gen_inject), random egress tready (90-100%), no pause,
// random trap-stream tready. The load leaves no room for a drop the model cannot time
// (lossy off): on Lab-min frames are drawn up to 512 bytes (oversize frames up to 1,718) with
// 0 to 48 idle beats between them, so that no ingress FIFO (two largest frames) can fill while
// the other sources send one frame each and the 16 KiB buffer does not run out; on the
// Edge-switch up to the largest frame with 0 to 16 idle beats. Every frame that no reset
// touched must leave exactly as predicted, or be dropped as predicted. Each reset's frames, by
// the chapters' recovery rules:
// * receive reset of port p (the aggregator chapter): frames of p whose last word had not
//   reached the parser input when the reset was asserted, and frames of p whose first beat
//   was driven before the release plus MARGIN core cycles, may be lost;
// * transmit reset of port q (the dispatcher chapter): frames to q not received by the MAC
//   when the reset was asserted whose first word went into q's egress FIFO before the release
//   plus MARGIN, may be lost (the transmit FIFO comes out empty and drops beats until a frame's
//   first beat);
// * control reset: the same for the CPU inject port (as a receive side) and the CPU port's
//   trap stream (as a transmit side); the register file keeps its values (SCRATCH is read
//   back);
// * core reset: the test stops offering frames, flushes the drivers (frames never driven are
//   withdrawn) and releases the reset once the frames on the wire have ended; every frame in
//   the switch may be lost, frames cut on the egress streams leave aborted (tolerated in the
//   window), and no frame from before the reset may leave after the init sweep and the new
//   configuration (the registers and tables are written again, as after power-up).
// A frame that a reset may take and that leaves must leave exactly as predicted. MARGIN covers
// the reset synchronizers (two edges) and the crossings.
// After the last reset and a drain, the counters are read (baseline), a last phase of
// +frames=N frames runs, and the counters read again must differ from the baseline by exactly
// the model's counts of that phase (strict: no drop the model cannot time).
// Plusargs: +events=N (default 6), +frames=N (default 300), +inj_pct=P (default 4).
class ita_test_reset_domains extends ita_test_base;
  localparam int unsigned MARGIN = 32;
  typedef enum int unsigned {
    EV_RX    = 0,
    EV_TX    = 1,
    EV_CTRL  = 2,
    EV_CORE  = 3,
    EV_RX_TX = 4
  } ev_e;
  int unsigned events;
  int unsigned frames;
  int unsigned inj_pct;
  ita_bridge_setup bs;
  ita_seq_unicast seq;
  bit traffic_on;
  bit feed_hold;
  int unsigned fed;
  int unsigned feed_limit;
  int unsigned took;  // frames marked by the current event

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("reset_domains", cfg);
    if (!$value$plusargs("events=%d", events)) events = 6;
    if (!$value$plusargs("frames=%d", frames)) frames = 300;
    if (!$value$plusargs("inj_pct=%d", inj_pct)) inj_pct = 4;
  endfunction

  local task configure();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      int unsigned ml;
      ml = (p % 2 == 1) ? 1518 : env.cfg.max_frame;
      env.regs.set_port(p, 1'b1, 1'b1, ml);
      env.mdl.tbl.max_len[p] = ml;
    end
    bs.apply(env);
    env.regs.write_reg(ita_regs_pkg::REG_SCRATCH, 32'h3c5a_a5c3);
  endtask

  // Keeps every driver busy while traffic_on and not feed_hold; stops after feed_limit frames.
  local task feeder();
    forever begin
      @(posedge env.crif.core_clk);
      if (!traffic_on || feed_hold || fed >= feed_limit) continue;
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        if (env.drv[p].mbx.num() >= 2) continue;
        void'(env.send(seq.gen_frame(p)));
        fed++;
      end
      if (env.cpu.mbx.num() == 0 && $urandom_range(999) < 10 * inj_pct) begin
        void'(env.send(seq.gen_inject()));
        fed++;
      end
    end
  endtask

  local function bit passed_parser(ita_mdl_expect x, longint unsigned ta);
    int unsigned t;
    t = x.frm.tag();
    return env.core_mon.last_of.exists(t) && env.core_mon.last_of[t] < ta;
  endfunction

  local function bit open_state(ita_mdl_expect x);
    return x.state inside {ita_mdl_expect::ST_PENDING, ita_mdl_expect::ST_UNDECIDED};
  endfunction

  local function void touch(ita_mdl_expect x, bit core);
    if (!x.touched) took++;
    env.sb.touch(x, core);
  endfunction

  // Receive side of source src (a MAC port, or the CPU inject port): at the assertion ta, the
  // frames of src not past the parser input; after the release, those driven before tr.
  local function void mark_rx(int unsigned src, longint unsigned ta, longint unsigned t_end,
                              bit at_assert);
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      x = env.sb.all[i];
      if (x.frm.src_port != src || !open_state(x) || passed_parser(x, ta)) continue;
      if (at_assert || (x.frm.t_first != 0 && x.frm.t_first <= t_end)) touch(x, 1'b0);
    end
  endfunction

  // Transmit side of port q: at the assertion, frames to q already written into its egress
  // FIFO and not received; later, frames whose first word was written up to t_end.
  local function void mark_tx_assert(int unsigned q);
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      x = env.sb.all[i];
      if (x.state != ita_mdl_expect::ST_PENDING) continue;
      foreach (x.copies[j]) begin
        if (x.copies[j].port == q && x.copies[j].state == ita_mdl_copy::CS_PENDING &&
            env.core_mon.ef_start_of.exists(
                x.frm.tag()
            )) begin
          touch(x, 1'b0);
          break;
        end
      end
    end
  endfunction

  // Scans the egress FIFO log from pos (advanced to its end): marks frames to q that started
  // up to t_end. Returns 1 once a frame to q that started after t_end has been logged (the
  // frames of one port are written one after the other, so every earlier one is logged).
  local function bit scan_tx(int unsigned q, longint unsigned t_end, ref int unsigned pos);
    bit done;
    done = 1'b0;
    for (; pos < env.core_mon.ef_log.size(); pos++) begin
      ita_core_monitor::ef_rec_t r;
      r = env.core_mon.ef_log[pos];
      if (r.port != q) continue;
      if (r.first > t_end) done = 1'b1;
      else if (env.sb.by_tag.exists(
              r.tag
          ) && env.sb.by_tag[r.tag].state == ita_mdl_expect::ST_PENDING)
        touch(env.sb.by_tag[r.tag], 1'b0);
    end
    return done;
  endfunction

  // Holds a reset for at least two cycles of the slowest clock (ctrl_clk) plus a random time.
  local task hold_reset();
    repeat (3 + $urandom_range(6)) @(posedge env.crif.ctrl_clk);
  endtask

  // The transmit-side scan from log entry pos after a release at tr: until a frame to q that
  // started after tr + MARGIN is logged, or 20,000 core cycles.
  local task follow_tx(int unsigned q, longint unsigned tr, int unsigned pos);
    longint unsigned t0;
    t0 = env.crif.core_cycle;
    while (!scan_tx(
        q, tr + MARGIN, pos
    ) && env.crif.core_cycle - t0 < 20000)
      @(posedge env.crif.core_clk);
  endtask

  local task reset_rx(int unsigned p);
    longint unsigned ta;
    longint unsigned tr;
    ta = env.crif.core_cycle;
    env.crif.rx_rst_n[p] = 1'b0;
    mark_rx(p, ta, 0, 1'b1);
    hold_reset();
    env.crif.rx_rst_n[p] = 1'b1;
    tr = env.crif.core_cycle;
    repeat (MARGIN) @(posedge env.crif.core_clk);
    mark_rx(p, ta, tr + MARGIN, 1'b0);
    $display("%s: receive reset of port %0d, core cycles %0d to %0d", name, p, ta, tr);
  endtask

  local task reset_tx(int unsigned q);
    longint unsigned ta;
    longint unsigned tr;
    int unsigned pos;
    ta = env.crif.core_cycle;
    env.crif.tx_rst_n[q] = 1'b0;
    pos = env.core_mon.ef_log.size();
    mark_tx_assert(q);
    hold_reset();
    env.crif.tx_rst_n[q] = 1'b1;
    tr = env.crif.core_cycle;
    follow_tx(q, tr, pos);
    $display("%s: transmit reset of port %0d, core cycles %0d to %0d", name, q, ta, tr);
  endtask

  local task reset_ctrl();
    longint unsigned ta;
    longint unsigned tr;
    int unsigned pos;
    bit [31:0] v;
    env.axil.hold();
    ta = env.crif.core_cycle;
    env.crif.ctrl_rst_n = 1'b0;
    pos = env.core_mon.ef_log.size();
    mark_rx(env.cfg.cpu_port, ta, 0, 1'b1);
    mark_tx_assert(env.cfg.cpu_port);
    hold_reset();
    env.crif.ctrl_rst_n = 1'b1;
    tr = env.crif.core_cycle;
    env.axil.reset_signals();
    env.axil.unhold();
    withdraw_skipped();
    repeat (MARGIN) @(posedge env.crif.core_clk);
    mark_rx(env.cfg.cpu_port, ta, tr + MARGIN, 1'b0);
    follow_tx(env.cfg.cpu_port, tr, pos);
    $display("%s: control reset, core cycles %0d to %0d", name, ta, tr);
    // The register file keeps its values over a control reset.
    env.regs.read_reg(ita_regs_pkg::REG_SCRATCH, v);
    if (v != 32'h3c5a_a5c3) fail($sformatf("SCRATCH reads %08x after a control reset", v));
  endtask

  // Frames the CPU agent took from its mailbox during a reset and did not drive.
  local function void withdraw_skipped();
    while (env.cpu.skipped.size() > 0) begin
      ita_frame f;
      f = env.cpu.skipped.pop_front();
      env.sb.withdraw(env.sb.by_tag[f.id]);
    end
  endfunction

  local task reset_core();
    longint unsigned ta;
    longint unsigned tr;
    longint unsigned t0;
    feed_hold = 1'b1;
    ta = env.crif.core_cycle;
    env.crif.core_rst_n = 1'b0;
    env.sb.abort_ok = 1'b1;
    hold_reset();
    // Frames queued and never driven are taken back; the frames on the wire end.
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      ita_frame f;
      while (env.drv[p].mbx.try_get(f)) env.sb.withdraw(env.sb.by_tag[f.id]);
    end
    begin
      ita_frame f;
      while (env.cpu.mbx.try_get(f)) env.sb.withdraw(env.sb.by_tag[f.id]);
    end
    t0 = env.crif.core_cycle;
    while (!env.drivers_idle() && env.crif.core_cycle - t0 < 100000) @(posedge env.crif.core_clk);
    if (!env.drivers_idle()) fail("drivers not idle after a core reset");
    withdraw_skipped();
    foreach (env.sb.all[i]) if (open_state(env.sb.all[i])) touch(env.sb.all[i], 1'b1);
    env.crif.core_rst_n = 1'b1;
    tr = env.crif.core_cycle;
    init();
    configure();
    env.sb.recovery();
    env.sb.abort_ok = 1'b0;
    feed_hold = 1'b0;
    $display("%s: core reset, core cycles %0d to %0d, recovered at %0d", name, ta, tr,
             env.crif.core_cycle);
  endtask

  local task do_event(ev_e k);
    int unsigned p;
    int unsigned q;
    took = 0;
    p = $urandom_range(env.cfg.nports - 1);
    q = $urandom_range(env.cfg.nports - 1);
    case (k)
      EV_RX:   reset_rx(p);
      EV_TX:   reset_tx(q);
      EV_CTRL: reset_ctrl();
      EV_CORE: reset_core();
      default: begin
        fork
          reset_rx(p);
          begin
            repeat ($urandom_range(8)) @(posedge env.crif.core_clk);
            reset_tx(q);
          end
        join
      end
    endcase
    $display("%s: %s: %0d frames may have been taken", name, k.name(), took);
    env.cov.sample_reset((k == EV_RX_TX) ? 0 : int'(k), took != 0);
    if (k == EV_RX_TX) env.cov.sample_reset(1, took != 0);
  endtask

  virtual task body();
    bit ok;
    ev_e order[$];
    ita_mdl_counters base;
    ita_mdl_counters dut;
    int unsigned bad;
    reset_all(40, 20);
    init();
    env.axil.delay_max = 1;
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.write_maps = 1'b0;
    seq = new(env, bs);
    seq.len_cap = edge_cfg ? 0 : 512;
    configure();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode    = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max    = edge_cfg ? 16 : 48;
      env.drv[p].mid_gap_pct = 0;
      env.mon[p].ready_pct   = 90 + $urandom_range(10);
      env.mon[p].pause_en    = 1'b0;
    end
    env.cpu.trap_ready_pct = 70;
    env.mdl.lossy = 1'b0;
    // Every kind once, then more receive and transmit resets, in random order
    order = '{EV_RX, EV_TX, EV_CTRL, EV_CORE, EV_RX_TX};
    while (order.size() < events) order.push_back(ev_e'($urandom_range(1)));
    order.shuffle();
    traffic_on = 1'b1;
    feed_hold  = 1'b0;
    fed        = 0;
    feed_limit = '1;
    fork
      feeder();
    join_none
    foreach (order[i]) begin
      repeat (1000 + $urandom_range(2000)) @(posedge env.crif.core_clk);
      do_event(order[i]);
    end
    repeat (2000) @(posedge env.crif.core_clk);
    traffic_on = 1'b0;
    env.drain(8000, 64'd2_000_000, ok);
    if (!ok) fail("traffic did not drain after the resets");
    $display("%s: after %0d resets: %s", name, order.size(), env.sb.summary());
    // Last phase, counted from a baseline
    env.sb.new_epoch();
    base = new(env.cfg);
    env.read_counters(base);
    fed        = 0;
    feed_limit = frames;
    traffic_on = 1'b1;
    while (fed < feed_limit) @(posedge env.crif.core_clk);
    traffic_on = 1'b0;
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail("traffic of the last phase did not drain");
    env.sb.finish();
    dut = new(env.cfg);
    env.read_counters(dut);
    dut.sub(base);
    dut_cnt = dut;
    bad = env.sb.check_counters(dut, 1'b1);
    $display("%s: counters of the last phase (read back minus the baseline): %0d mismatches", name,
             bad);
    if (bad != 0) errors++;
  endtask
endclass : ita_test_reset_domains
