// ita_test_buffer_exhaust: buffer exhaustion in the middle of a packet (a corner case of the
// requirements). Every MAC port's egress is paused (pause held high), so the scheduler starts
// no frame and the buffer only fills; then every port sends frames of the configuration's
// largest size (Ethernet / IPv4 / UDP) to random other ports, together about 1.5 times the
// buffer's cells plus eight frames. The admission thresholds are turned off first (ALPHA 0,
// RESERVE 0 on every queue, read back against the model): with the reset default (alpha 1)
// admission would drop each queue's excess at its threshold, before the buffer is full. Once the buffer is full, a frame finds no free cell in the
// middle and must be aborted with DROP_BUF_EXHAUSTED, its cells returned. When the drivers are
// done the pauses are released and every admitted frame must leave intact and in order.
// Checks: scoreboard (frames lost only to drops the model cannot time, reconciled with the
// counters), every counter against the model, and the switch's count of DROP_BUF_EXHAUSTED
// at least one (the buffer holds fewer cells than were offered, so exhaustion must occur), and
// at least one frame delivered after the release. Prints "MEASURE buffer_exhaust_drops = N
// frames" for information. At the end the interrupt status must hold exactly INIT_DONE, the
// events of the delivered frames (none: bridged frames) and the buffer-exhausted event, plus
// the ingress-drop and no-descriptor events exactly when the switch counted such drops (the
// register map chapter, "Interrupts"; ita_mdl_irq).
// Plusargs: +extra=N frames beyond 1.5 buffers (default 8).
class ita_test_buffer_exhaust extends ita_test_base;
  int unsigned extra;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("buffer_exhaust", cfg);
    if (!$value$plusargs("extra=%d", extra)) extra = 8;
  endfunction

  virtual task body();
    bit ok;
    int unsigned len;
    int unsigned cells_per_frame;
    int unsigned n;
    longint unsigned t0;
    longint unsigned exhausted;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    begin
      int unsigned bad;
      env.regs.adm_off();
      env.regs.check_adm(bad);
      if (bad != 0) fail($sformatf("admission configuration: %0d entries differ", bad));
    end
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct  = 100;
      env.mon[p].pause_en   = 1'b0;
      env.mon[p].pause_hold = 1'b1;
      env.drv[p].gap_mode   = ita_mac_driver::GAP_ZERO;
    end
    env.mdl.lossy = 1'b1;
    // Let the held pause reach the scheduler before the first frame
    repeat (100) @(posedge env.crif.core_clk);
    len = env.cfg.max_frame;
    cells_per_frame = (len + ita_cfg_pkg::CELL_B - 1) / ita_cfg_pkg::CELL_B;
    n = (3 * env.cfg.ncells) / (2 * cells_per_frame) + extra;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned src;
      int unsigned dst;
      src = i % env.cfg.nports;
      dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      void'(env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, len)));
    end
    $display("%s: %0d frames of %0d bytes (%0d cells each) offered to a buffer of %0d cells", name,
             n, len, cells_per_frame, env.cfg.ncells);
    t0 = env.crif.core_cycle;
    while (!env.drivers_idle() && env.crif.core_cycle - t0 < 2_000_000)
      @(posedge env.crif.core_clk);
    repeat (2000) @(posedge env.crif.core_clk);
    if (env.sb.received != 0)
      fail($sformatf("%0d frames left through paused ports", env.sb.received));
    for (int unsigned p = 0; p < env.cfg.nports; p++) env.mon[p].pause_hold = 1'b0;
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail("traffic did not drain");
    env.sb.finish();
    check_counters(1'b0);
    exhausted = dut_cnt.drop[ita_pkg::DROP_BUF_EXHAUSTED].pkts;
    measure("buffer_exhaust_drops", exhausted, "frames");
    $display("%s: %0d frames delivered after the release", name, env.sb.received);
    if (exhausted == 0) fail("no frame was dropped for buffer exhaustion");
    if (env.sb.received == 0) fail("no frame delivered after the release");
    begin
      bit [31:0] st;
      bit [31:0] ev;
      ev = 32'h1 << ita_mdl_irq::EV_INIT_DONE;
      ev[ita_mdl_irq::EV_BM_EXHAUSTED] = 1'b1;
      ev[ita_mdl_irq::EV_ING_DROP] = (dut_cnt.drop[ita_pkg::DROP_ING_OVERFLOW].pkts != 0);
      ev[ita_mdl_irq::EV_BM_NO_PD] = (dut_cnt.drop[ita_pkg::DROP_NO_DESCRIPTOR].pkts != 0);
      foreach (env.sb.all[i])
      if (env.sb.all[i].state == ita_mdl_expect::ST_RECEIVED)
        ev |= ita_mdl_irq::frame_events(env.sb.all[i], env.cfg.cpu_port);
      env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, st);
      $display("%s: IRQ_STATUS %08x, model %08x", name, st, ev);
      if (st != ev) fail($sformatf("IRQ_STATUS %08x, model %08x", st, ev));
      // Every bit is masked after reset; init done is sampled by the interrupts run.
      for (int unsigned b = 0; b < 8; b++)
      if (st[b] && ev[b] && b != ita_mdl_irq::EV_INIT_DONE) env.cov.sample_irq(b, 1'b1);
    end
  endtask
endclass : ita_test_buffer_exhaust
