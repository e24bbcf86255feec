// ita_test_slow_port: one slow, heavily oversubscribed port under the reset state of the
// admission thresholds (the buffer manager chapter, "Enqueue stage and admission": alpha 1 and
// a reserve of one cell on every queue, no port limit), in both configurations.
//
// Setup: bridging, one host per port, every frame in queue 0. The admission configuration is
// read back first and must be the model's reset state (TBL_BM_QADM of every queue, TBL_BM_PADM
// of every port, the reserve sum in TBL_BM_ADM). Port SLOW's MAC takes SLOW_READY_PCT % of the
// beats and pauses often, for long stretches (pause_long_pct), while every other MAC port sends
// every second frame to it (FRAME_B bytes) and the others to random other ports that are not
// SLOW (random lengths), and SLOW sends to the other ports: about two thirds of a source's
// bytes go to SLOW, which transmits a small part of them. Edge-switch:
// every port at line rate with the 25GbE spacing. Lab-min, whose 128-bit core carries less
// than its four ports: each port at about 3/5 of line rate (idle beats after each frame, as
// the incast run), within what the core carries. When the drivers are done, SLOW's MAC takes
// every beat again and the switch drains.
// Checks: frames not to SLOW are never lost (their predictions may not lose them: the
// scoreboard reports any loss as an error) and leave in order, byte for byte; frames to SLOW
// may be lost only to admission: the switch counts no buffer exhaustion, no ingress overflow
// and no descriptor shortage, at least one admission drop, and exactly as many admission drops
// as frames lost, all charged to SLOW's queues (TBL_OBS_Q_CNT drop counts: SLOW's queue 0
// equal to the frames lost, every other queue 0); every other counter against the model
// (check_counters, check_losses); no cell leaked at quiescence. The lowest free-cell count and
// shared pool read while the traffic runs (TBL_BM_ADM every POLL_CYCLES core cycles) are
// printed for information. Prints "MEASURE slow_port_admission_drops = N frames" and
// "MEASURE slow_port_lost_to_other_ports = L frames" (asserted 0).
// Plusargs: +frames=N per source port (default 160).
class ita_test_slow_port extends ita_test_base;
  localparam int unsigned SLOW = 2;
  localparam int unsigned SLOW_READY_PCT = 20;
  localparam int unsigned FRAME_B = 1500;
  localparam int unsigned POLL_CYCLES = 2000;
  localparam int unsigned LAB_PACE_NUM = 3;
  localparam int unsigned LAB_PACE_DEN = 5;
  int unsigned frames;
  bit polling;
  longint unsigned min_free;
  longint unsigned min_shared;
  longint unsigned polls;
  int unsigned sources_done;
  ita_bridge_setup bs;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("slow_port", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 160;
  endfunction

  // Sends one frame; only frames to SLOW may be lost (admission).
  local function void send_one(int unsigned src, int unsigned dst, int unsigned len);
    ita_mdl_expect x;
    x = env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, len));
    x.may_lose = (dst == SLOW);
    foreach (x.copies[j]) x.copies[j].may_lose = (dst == SLOW);
  endfunction

  // A random MAC port other than src and SLOW.
  local function int unsigned other_dst(int unsigned src);
    int unsigned d;
    do d = $urandom_range(env.cfg.nports - 1); while (d == src || d == SLOW);
    return d;
  endfunction

  // Port src sends n frames: every second one to SLOW (a port other than SLOW), the others to
  // other ports. Lab-min: after each frame's 25GbE spacing, idle beats for 2/3 of the frame's
  // beats (3/5 of line rate).
  local task source(int unsigned src, int unsigned n);
    virtual ita_mac_rx_if v;
    v = env.drv[src].vif;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned dst;
      int unsigned len;
      if (src != SLOW && i % 2 == 0) begin
        dst = SLOW;
        len = FRAME_B;
      end else begin
        dst = other_dst(src);
        len = 64 + $urandom_range(FRAME_B - 64);
      end
      if (!edge_cfg) begin
        while (!env.drv[src].idle()) @(posedge v.clk);
        repeat (((len + 7) / 8) * (LAB_PACE_DEN - LAB_PACE_NUM) / LAB_PACE_NUM) @(posedge v.clk);
      end
      send_one(src, dst, len);
    end
    sources_done++;
  endtask

  // Free cells (TBL_BM_ADM bits 15:0) and shared free cells S (bits 47:32) while polling.
  local task poll_adm();
    while (polling) begin
      bit [127:0] d;
      repeat (POLL_CYCLES) @(posedge env.crif.core_clk);
      env.regs.ta_read(ita_pkg::TBL_BM_ADM, 0, d);
      polls++;
      if (longint'(d[15:0]) < min_free) min_free = d[15:0];
      if (longint'(d[47:32]) < min_shared) min_shared = d[47:32];
    end
  endtask

  virtual task body();
    bit ok;
    int unsigned bad;
    longint unsigned lost_other;
    longint unsigned lost_slow;
    longint unsigned adm;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    env.regs.check_adm(bad);
    if (bad != 0) fail($sformatf("admission reset state: %0d entries differ from the model", bad));
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_25G;
    end
    env.mon[SLOW].ready_pct      = SLOW_READY_PCT;
    env.mon[SLOW].pause_en       = 1'b1;
    env.mon[SLOW].pause_gap_max  = 2000;
    env.mon[SLOW].pause_long_pct = 50;
    env.mon[SLOW].pause_long     = 3000;
    env.mdl.lossy                = 1'b1;
    env.read_mc                  = 1'b1;
    min_free                     = '1;
    min_shared                   = '1;
    polls                        = 0;
    polling                      = 1'b1;
    sources_done                 = 0;
    fork
      poll_adm();
    join_none
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      automatic int unsigned pp = p;
      fork
        source(pp, frames);
      join_none
    end
    while (sources_done < env.cfg.nports || !env.drivers_idle()) @(posedge env.crif.core_clk);
    polling = 1'b0;
    env.mon[SLOW].ready_pct = 100;
    env.mon[SLOW].pause_en = 1'b0;
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("traffic did not drain");
    check_no_leak();
    env.sb.finish();
    check_counters(1'b0);
    bad = env.sb.check_losses(dut_cnt, env.read_mc);
    if (bad != 0) fail("losses by queue and source port differ from the counters");
    lost_other = 0;
    lost_slow  = 0;
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      x = env.sb.all[i];
      foreach (x.copies[j]) begin
        if (x.copies[j].state != ita_mdl_copy::CS_LOST) continue;
        if (x.copies[j].port == SLOW) lost_slow++;
        else lost_other++;
      end
    end
    adm = dut_cnt.drop[ita_pkg::DROP_ADMISSION].pkts;
    $display("%s: lowest free cells %0d, lowest shared pool %0d of %0d cells (%0d reads)", name,
             min_free, min_shared, env.cfg.ncells, polls);
    $display("%s: port %0d: %0d frames transmitted, %0d lost; %0d admission drops counted", name,
             SLOW, env.mon[SLOW].frames, lost_slow, adm);
    measure("slow_port_admission_drops", adm, "frames");
    measure("slow_port_lost_to_other_ports", lost_other, "frames");
    if (lost_other != 0)
      fail($sformatf("%0d frames to ports other than %0d lost", lost_other, SLOW));
    if (adm == 0)
      fail("no admission drop: the slow port was not oversubscribed past its threshold");
    if (adm != lost_slow)
      fail($sformatf(
           "%0d admission drops counted, %0d frames to port %0d lost", adm, lost_slow, SLOW));
    begin
      ita_pkg::drop_reason_e none[3] = '{
          ita_pkg::DROP_BUF_EXHAUSTED,
          ita_pkg::DROP_ING_OVERFLOW,
          ita_pkg::DROP_NO_DESCRIPTOR
      };
      foreach (none[i])
      if (dut_cnt.drop[none[i]].pkts != 0)
        fail($sformatf("%0d drops %s counted", dut_cnt.drop[none[i]].pkts, none[i].name()));
    end
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      longint unsigned want;
      want = (q == env.cfg.qid(SLOW, 0)) ? lost_slow : 0;
      if (dut_cnt.qdrop[q].pkts != want)
        fail($sformatf(
             "queue %0d: %0d queue drops counted, %0d expected", q, dut_cnt.qdrop[q].pkts, want));
    end
  endtask
endclass : ita_test_slow_port
