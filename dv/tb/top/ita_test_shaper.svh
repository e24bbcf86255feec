// ita_test_shaper: measured shaper rates against the programmed ones, within the scheduler
// chapter's tolerance ("Shaper tolerance": 1 % of the programmed rate, over a window long
// enough that the chapter's bound, counted at the MAC output, is at most 1 % of R x W).
//
// Queue shaper: port QPORT queue 0 at QRATE (rate units of 2^-12 byte per core cycle:
// 10,240 = 2.5 bytes per cycle, half of 25 Gb/s at 625 MHz), burst BURST bytes. Port shaper:
// port PPORT at PRATE (8,192 = 2 bytes per cycle), burst BURST. Overhead 0 (the shapers
// charge pkt.len). Two MAC ports each send 64- to 128-byte frames at line rate to each shaped
// port (queue 0: traffic class 0), so both are backlogged and limited by their shaper alone;
// each shaped queue admits up to RESERVE cells (the excess is dropped by admission, lost
// frames reconciled with the counters). Measured at the MAC output: the bytes of the frames
// whose first beat leaves in a window of WINDOW core cycles that starts once SKIP frames have
// left, against R x W. Prints "MEASURE shaper_queue_rate_error = E basis_points" and "MEASURE
// shaper_port_rate_error = E basis_points" (relative, units of 0.01 %; target 100, the
// specification's 1 %) and the bound of the chapter for the window (information).
class ita_test_shaper extends ita_test_base;
  localparam int unsigned QPORT = 1;
  localparam int unsigned PPORT = 2;
  localparam int unsigned QRATE = 10240;
  localparam int unsigned PRATE = 8192;
  localparam int unsigned BURST = 256;
  localparam int unsigned RESERVE = 200;
  localparam int unsigned SKIP = 100;
  localparam longint unsigned WINDOW = 60000;
  ita_bridge_setup bs;
  bit stop;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("shaper", cfg);
  endfunction

  local task feed(int unsigned src, int unsigned dst);
    while (!stop) begin
      if (env.drv[src].mbx.num() < 4) begin
        ita_mdl_expect x;
        x = env.send(ita_seq_fixed::udp_frame(env.new_id(), src, dst, 64 + $urandom_range(64)));
        x.may_lose = 1'b1;
        foreach (x.copies[j]) x.copies[j].may_lose = 1'b1;
      end else @(posedge env.crif.core_clk);
    end
  endtask

  // Bytes of the frames received on port p whose first beat is in [t0, t0 + WINDOW).
  local function longint unsigned window_bytes(int unsigned p, longint unsigned t0);
    longint unsigned n;
    n = 0;
    foreach (env.sb.all[i])
    foreach (env.sb.all[i].copies[j]) begin
      ita_mdl_copy c;
      c = env.sb.all[i].copies[j];
      if (c.port != p || c.state != ita_mdl_copy::CS_RECEIVED) continue;
      if (c.t_first >= t0 && c.t_first < t0 + WINDOW) n += c.exp_data.size();
    end
    return n;
  endfunction

  local function void check(string what, longint unsigned c, int unsigned rate);
    longint unsigned want;
    longint unsigned e;
    longint unsigned bound;
    // R x W in bytes = rate x W / 4096
    want = (longint'(rate) * WINDOW) / 4096;
    e = (c > want) ? c - want : want - c;
    e = (e * 10000) / want;
    // Chapter bound at the MAC: B + 2 L + R (N + 8) + (PED_DESC_SLOTS + 2) L, L = 128
    bound = BURST + 2 * 128 + (longint'(rate) * (env.cfg.nports + 1 + 8)) / 4096 +
        (ita_pkg::PED_DESC_SLOTS + 2) * 128;
    $display("%s: %s: %0d bytes in %0d cycles, programmed %0d bytes; chapter bound %0d bytes %s",
             name, what, c, WINDOW, want, bound, "(information)");
    measure($sformatf("shaper_%s_rate_error", what), e, "basis_points");
    if (e > 100) fail($sformatf("%s shaper: rate error %0d basis points, tolerance 100", what, e));
  endfunction

  virtual task body();
    bit ok;
    longint unsigned t0;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    env.regs.set_sch_queue(env.cfg.qid(QPORT, 0), 1'b0, 1'b1, 1, QRATE, BURST);
    env.regs.set_sch_port(PPORT, 1'b1, 4, 0, PRATE, BURST);
    env.regs.set_bm_qadm(env.cfg.qid(QPORT, 0), 15, RESERVE);
    env.regs.set_bm_qadm(env.cfg.qid(PPORT, 0), 15, RESERVE);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
      env.drv[p].gap_mode  = ita_mac_driver::GAP_25G;
    end
    env.mdl.lossy = 1'b1;
    stop = 1'b0;
    fork
      feed(0, QPORT);
      feed(3, QPORT);
      feed(PPORT == 2 ? 1 : 0, PPORT);
      feed(env.cfg.nports - 1, PPORT);
    join_none
    while (env.mon[QPORT].frames < SKIP || env.mon[PPORT].frames < SKIP)
      @(posedge env.crif.core_clk);
    t0 = env.crif.core_cycle;
    while (env.crif.core_cycle < t0 + WINDOW + 200) @(posedge env.crif.core_clk);
    stop = 1'b1;
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("traffic did not drain");
    env.sb.finish();
    check_counters(1'b0);
    check("queue", window_bytes(QPORT, t0), QRATE);
    check("port", window_bytes(PPORT, t0), PRATE);
  endtask
endclass : ita_test_shaper
