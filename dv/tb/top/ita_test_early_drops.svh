// ita_test_early_drops: frames that arrive before the init sweeps are done. The integration
// chapter ("Resets"): software waits for init done, frames that arrive before it are dropped
// and counted; the ingress chapter (frame checks): such a frame is discarded whole as
// DROP_RX_DISABLED (init sweep not done at its first beat), with the bytes received, one
// drop event at its last beat; the observability chapter counts that event in TBL_OBS_DROP_CNT
// and no other counter (no receive event: the frame never reaches the packer); the register
// chapter sets IRQ_STATUS.ING_DROP with it. The model predicts each frame so
// (ita_mdl_switch::init_done = 0), and every counter table is compared with it (strict).
//
// Phase 1: every reset released in one core cycle. Every MAC port sends frames of 60 to 300
// bytes back to back (tvalid held high) from the first receive cycle after the release, for
// +window=N core cycles (default: Lab-min 700, Edge-switch 2,400): longer than the counter
// sweep (total queues x 8 cycles: 160, 576) and shorter than the prefix-match engine's init
// sweep (1,280, 39,424 cycles), the longest that the chapters give. A STATUS read after the
// last frame's last beat must still show INIT_DONE 0, else the run cannot tell the frames
// that arrived before it and fails. The first frame of each port has its first beat in the
// first receive cycle after the release, while the port's synchronized reset is still low
// (the reset synchronizers release after two clock edges): the ingress chapter takes a frame
// only after a cycle without tvalid or a last beat since the reset, so the tail of that
// frame is not a frame and that first frame is neither counted nor forwarded (not offered to
// the model); every later frame is counted once.
// Phase 2: receive disabled on every port (so that nothing is forwarded), frames back to
// back again, the core reset asserted while they arrive and held for 60 core cycles with the
// frames going on; the frames then stop at their ends and the core reset is released in the
// idle gap; 16 core cycles after the release (the port's synchronizer and an idle cycle out
// of reset) the frames start again, for the same window, each one counted (the core reset
// returns PORT_CTRL to its reset value and the sweeps restart, so they all arrive before init
// done). The frames before the release are not counted after it (the sweep clears the
// counters). The same checks as in phase 1.
// Checks of each phase: every counter table (ports, queues, drop reasons, replicator and
// exact-match tables) equal to the model's counts (strict); IRQ_STATUS equal to the model's
// (INIT_DONE and ING_DROP); the evt_lost flag of TBL_ING_PORT 0 on every MAC port; at least
// one counted frame per port whose last beat came before the end of the counter sweep (the
// window this run is for).
// Plusargs: +window=N (core cycles of early traffic per phase).
class ita_test_early_drops extends ita_test_base;
  localparam int unsigned MIN_LEN = 60;
  localparam int unsigned MAX_LEN = 300;
  localparam int unsigned CORE_HOLD = 60;  // core cycles the core reset is held under traffic
  localparam int unsigned IDLE_AFTER = 16;  // idle core cycles after the core reset's release
  int unsigned window;
  longint unsigned t_rel;  // core cycle of the release of the phase
  ita_mdl_expect counted[$];  // the frames of the phase offered to the model
  ita_mdl_irq irq;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("early_drops", cfg);
    if (!$value$plusargs("window=%d", window)) window = (cfg.CORE_W == 512) ? 2400 : 700;
    irq = new();
  endfunction

  // A frame of random bytes (its tag its id); early frames never reach the parser.
  local function ita_frame early_frame(int unsigned p);
    ita_frame f;
    f = new();
    f.id = env.new_id();
    f.src_port = p;
    repeat ($urandom_range(MAX_LEN, MIN_LEN)) f.data.push_back(8'($urandom));
    f.set_tag(f.id);
    f.stack_name = "early";
    return f;
  endfunction

  // Offers a frame to the model (predicted before init done) and queues it.
  local function void send_counted(int unsigned p);
    ita_mdl_expect x;
    x = env.send(early_frame(p));
    counted.push_back(x);
  endfunction

  // Queues a frame that the model is not told of (see the header).
  local function void send_uncounted(int unsigned p);
    void'(env.drv[p].mbx.try_put(early_frame(p)));
  endfunction

  // Keeps every port's queue two frames deep for n core cycles.
  local task feed(int unsigned n, bit model);
    repeat (n) begin
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        while (env.drv[p].mbx.num() < 2) begin
          if (model) send_counted(p);
          else send_uncounted(p);
        end
      end
      @(posedge env.crif.core_clk);
    end
  endtask

  local task wait_drivers();
    while (!env.drivers_idle()) @(posedge env.crif.core_clk);
  endtask

  // The early traffic must have ended before init done: STATUS read after the last beat.
  local task check_before_init(string ph);
    bit [31:0] v;
    env.regs.read_reg(ita_regs_pkg::REG_STATUS, v);
    $display("%s: %s: early traffic ended at core cycle %0d (%0d after the release), %s %0d", name,
             ph, env.crif.core_cycle, env.crif.core_cycle - t_rel, "STATUS.INIT_DONE read",
             v[ita_regs_pkg::STATUS_INIT_DONE_BIT]);
    if (v[ita_regs_pkg::STATUS_INIT_DONE_BIT])
      fail($sformatf(
           "%s: init done before the early traffic ended (+window=%0d too long)", ph, window));
  endtask

  // The checks of a phase, once init is done (see the header).
  local task check_phase(string ph);
    bit [127:0] d;
    bit [31:0] st;
    int unsigned in_sweep[int unsigned];
    longint unsigned sweep_end;
    longint unsigned n_bytes;
    env.sb.finish();
    check_counters(1'b1);
    $display("%s: %s: %0d frames offered to the model, DROP_RX_DISABLED switch %0d/%0d, %s %0d/%0d",
             name, ph, counted.size(), dut_cnt.drop[ita_pkg::DROP_RX_DISABLED].pkts,
             dut_cnt.drop[ita_pkg::DROP_RX_DISABLED].bytes, "model",
             env.mdl.cnt.drop[ita_pkg::DROP_RX_DISABLED].pkts,
             env.mdl.cnt.drop[ita_pkg::DROP_RX_DISABLED].bytes);
    // Interrupt status: INIT_DONE and the events of the phase's frames
    irq.reset();
    irq.events(32'h1 << ita_mdl_irq::EV_INIT_DONE);
    foreach (counted[i]) irq.events(ita_mdl_irq::frame_events(counted[i], env.cfg.cpu_port));
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, st);
    if (st != irq.status) fail($sformatf("%s: IRQ_STATUS %08x, model %08x", ph, st, irq.status));
    // No drop event lost at the source
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.regs.ta_read(ita_pkg::TBL_ING_PORT, p, d);
      if (d[33]) fail($sformatf("%s: TBL_ING_PORT %0d: evt_lost set", ph, p));
    end
    // The run's premise: counted frames whose drop event comes during the counter sweep
    sweep_end = t_rel + env.cfg.total_queues() * 8;
    n_bytes   = 0;
    for (int unsigned p = 0; p < env.cfg.nports; p++) in_sweep[p] = 0;
    foreach (counted[i]) begin
      n_bytes += counted[i].frm.data.size();
      if (counted[i].frm.t_last < sweep_end) in_sweep[counted[i].frm.src_port]++;
    end
    foreach (in_sweep[p]) begin
      $display("%s: %s: port %0d: %0d counted frames ended within the counter sweep", name, ph, p,
               in_sweep[p]);
      if (in_sweep[p] == 0) fail($sformatf("%s: port %0d: no frame ended within the sweep", ph, p));
    end
    $display("%s: %s: %0d frames of %0d bytes in all arrived before init done", name, ph,
             counted.size(), n_bytes);
  endtask

  local task phase_power_up();
    virtual ita_clk_rst_if cr;
    cr = env.crif;
    env.mdl.init_done = 1'b0;
    counted.delete();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode   = ita_mac_driver::GAP_ZERO;
      env.drv[p].start_hold = 1'b1;
      send_uncounted(p);
      send_counted(p);
    end
    cr.core_rst_n = 1'b0;
    cr.ctrl_rst_n = 1'b0;
    cr.rx_rst_n   = '0;
    cr.tx_rst_n   = '0;
    repeat (40) @(posedge cr.core_clk);
    // Every reset released in one core cycle; the held first beats are sampled by the first
    // receive clock edge of each port after it.
    cr.core_rst_n = 1'b1;
    cr.ctrl_rst_n = 1'b1;
    cr.rx_rst_n   = '1;
    cr.tx_rst_n   = '1;
    for (int unsigned p = 0; p < env.cfg.nports; p++) env.drv[p].start_hold = 1'b0;
    t_rel = cr.core_cycle;
    $display("%s: phase 1: every reset released at core cycle %0d", name, t_rel);
    feed(window, 1'b1);
    wait_drivers();
    env.axil.reset_signals();
    repeat (4) @(posedge cr.ctrl_clk);
    check_before_init("phase 1");
    env.mdl.init_done = 1'b1;
    init();
    check_phase("phase 1");
  endtask

  local task phase_core_reset();
    virtual ita_clk_rst_if cr;
    cr = env.crif;
    for (int unsigned p = 0; p < env.cfg.nports; p++)
      env.regs.set_port(p, 1'b0, 1'b1, env.cfg.max_frame);
    repeat (200) @(posedge cr.core_clk);
    feed(200 + $urandom_range(100), 1'b0);
    cr.core_rst_n = 1'b0;
    $display("%s: phase 2: core reset asserted at core cycle %0d under traffic", name,
             cr.core_cycle);
    feed(CORE_HOLD, 1'b0);
    wait_drivers();
    repeat (4) @(posedge cr.core_clk);
    env.sb.new_epoch();
    env.mdl.init_done = 1'b0;
    counted.delete();
    cr.core_rst_n = 1'b1;
    t_rel = cr.core_cycle;
    $display("%s: phase 2: core reset released at core cycle %0d", name, t_rel);
    repeat (IDLE_AFTER) @(posedge cr.core_clk);
    feed(window - IDLE_AFTER, 1'b1);
    wait_drivers();
    check_before_init("phase 2");
    env.mdl.init_done = 1'b1;
    init();
    check_phase("phase 2");
  endtask

  virtual task body();
    env.read_mc   = 1'b1;
    env.mdl.lossy = 1'b0;
    phase_power_up();
    phase_core_reset();
  endtask
endclass : ita_test_early_drops
