// ita_test_interrupts: the interrupt registers and the interrupt output at the top level,
// against the interrupt model (ita_mdl_irq, from the register map chapter, "Interrupts").
//
// 1. After reset and the init sweep: IRQ_STATUS holds INIT_DONE only, every bit masked,
//    nothing pending, o_irq low (and known).
// 2. Software: +sw_ops random register operations (IRQ_SET with any bits, IRQ_STATUS W1C,
//    IRQ_MASK, the per-unit status W1C and mask views, unit numbers 0 to 5), each followed by a
//    read of every interrupt register, the per-unit views of a random unit and the level of
//    o_irq, all against the model; IRQ_SET reads 0; the per-unit registers of unit 6 are
//    unmapped (SLVERR).
// 3. Events, one phase each, every bit cleared first and a random mask over the units: a runt
//    (ingress drop); a frame from a port with receive disabled, with the aggregator's unit
//    masked, then unmasked through IRQ_UNIT_MASK and cleared through IRQ_UNIT_STATUS; a frame
//    with an IPv4 header checksum error (malformed); a frame to the trap entry (trap); a
//    directed inject to the CPU port and an inject with an invalid header; a table access to a
//    table id no unit owns with TA_TIMEOUT = 64 (SLVERR, TA_STATUS timeout, read data 0, the
//    timeout event); +frames=N random frames of ita_seq_unicast with CPU injects; buffer
//    exhaustion (admission thresholds off, every egress port paused while sixteen largest
//    frames more than the buffer holds arrive from the MAC ports other than the mirror port;
//    the thresholds back at their reset state afterwards). After each phase the status
//    must hold exactly the events its frames cause by the units' chapters
//    (ita_mdl_irq::frame_events, for frames whose fate the scoreboard confirmed), plus buffer
//    exhaustion in the exhaustion phase, and the bits of drops the model cannot time when the
//    switch counted such a drop in the phase (their counts are reconciled with the lost
//    frames at the end); the transmit underrun bit must never be set. o_irq must follow
//    IRQ_PENDING within SETTLE control cycles of the register write that changes it (one
//    core cycle and a two-flop synchronizer, the chapter's path).
// 4. Every frame checked by the scoreboard, every counter against the model at the end.
// Not provoked: BM_NO_PD (the shipped configurations have as many packet descriptors as
// cells, so the cells run out first); its bit is exercised through IRQ_SET only.
// The exhaustion phase runs on Lab-min (+exhaust=1, its default there); on the Edge-switch,
// where filling the 1 MiB buffer and draining it costs the most simulation time of this
// test, the buffer_exhaust run checks the interrupt status after its exhaustion instead
// (+exhaust=0, its default there).
// Plusargs: +sw_ops=N (default 24), +frames=N (default 150), +exhaust=0|1.
class ita_test_interrupts extends ita_test_base;
  localparam int unsigned SETTLE = 6;  // control cycles for o_irq after a register write
  localparam bit [7:0] TBL_NONE = 8'hA5;  // a table id that no unit owns
  int unsigned sw_ops;
  int unsigned frames;
  int unsigned exhaust;
  ita_mdl_irq irq;
  ita_bridge_setup bs;
  ita_seq_unicast seq;
  longint unsigned untimed_base[3];
  int unsigned phase_start;
  bit phase_lossy;
  bit [31:0] seen_events;  // event bits seen set by events over the run

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("interrupts", cfg);
    if (!$value$plusargs("sw_ops=%d", sw_ops)) sw_ops = 24;
    if (!$value$plusargs("frames=%d", frames)) frames = 150;
    if (!$value$plusargs("exhaust=%d", exhaust)) exhaust = edge_cfg ? 0 : 1;
    irq = new();
    seen_events = '0;
  endfunction

  local function bit [15:0] unit_status_addr(int unsigned u);
    return ita_regs_pkg::REG_IRQ_UNIT_BASE + 16'(8 * u);
  endfunction

  local function bit [15:0] unit_mask_addr(int unsigned u);
    return ita_regs_pkg::REG_IRQ_UNIT_BASE + 16'(8 * u + 4);
  endfunction

  local task expect_reg(string what, bit [15:0] addr, bit [31:0] exp, bit [31:0] dont_care = '0);
    bit [31:0] v;
    env.regs.read_reg(addr, v);
    if (((v ^ exp) & ~dont_care) != 0) fail($sformatf("%s reads %08x, model %08x", what, v, exp));
  endtask

  // Waits SETTLE control cycles, then o_irq must equal the model's level for 4 more.
  local task check_level(string where);
    repeat (SETTLE) @(posedge env.crif.ctrl_clk);
    repeat (4) begin
      @(posedge env.crif.ctrl_clk);
      if ($isunknown(ita_tb_vifs::axil.irq)) begin
        fail($sformatf("%s: o_irq unknown", where));
        return;
      end
      if (ita_tb_vifs::axil.irq !== irq.level()) begin
        fail($sformatf(
             "%s: o_irq %0b, model %0b (pending %08x)",
             where,
             ita_tb_vifs::axil.irq,
             irq.level(),
             irq.pending()
             ));
        return;
      end
    end
  endtask

  // Reads every interrupt register and the views of unit u against the model; bits in
  // optional may be set or clear in IRQ_STATUS (events the model cannot time): the model takes
  // them as read.
  local task check_regs(string where, int unsigned u, bit [31:0] optional = '0);
    bit [31:0] st;
    // Right after the write that changed IRQ_PENDING (or, with optional bits, once the status
    // has been read)
    if (optional == 0) check_level(where);
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, st);
    if (((st ^ irq.status) & ~optional) != 0)
      fail($sformatf(
           "%s: IRQ_STATUS %08x, model %08x (optional %08x)", where, st, irq.status, optional));
    irq.status = (irq.status & ~optional) | (st & optional);
    expect_reg({where, ": IRQ_MASK"}, ita_regs_pkg::REG_IRQ_MASK, irq.mask);
    expect_reg({where, ": IRQ_PENDING"}, ita_regs_pkg::REG_IRQ_PENDING, irq.pending());
    expect_reg({where, ": IRQ_SUMMARY"}, ita_regs_pkg::REG_IRQ_SUMMARY, irq.summary());
    expect_reg({where, ": IRQ_SET"}, ita_regs_pkg::REG_IRQ_SET, '0);
    expect_reg($sformatf("%s: IRQ_UNIT_STATUS(%0d)", where, u), unit_status_addr(u),
               irq.unit_status(u));
    expect_reg($sformatf("%s: IRQ_UNIT_MASK(%0d)", where, u), unit_mask_addr(u), irq.unit_mask(u));
    if (optional != 0) check_level(where);
  endtask

  local task write_status(bit [31:0] v);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, v);
    irq.write_status(v);
  endtask

  local task write_mask(bit [31:0] v);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_MASK, v);
    irq.write_mask(v);
  endtask

  // One random software operation on the interrupt registers.
  local task sw_op();
    bit [31:0] v;
    int unsigned u;
    v = $urandom;
    if ($urandom_range(1) == 0) v &= 32'h0000_00ff | (32'h1 << $urandom_range(31));
    u = $urandom_range(ita_mdl_irq::UNITS - 1);
    case ($urandom_range(
        4
    ))
      0: begin
        env.regs.write_reg(ita_regs_pkg::REG_IRQ_SET, v);
        irq.write_set(v);
      end
      1: write_status(v);
      2: write_mask(v);
      3: begin
        env.regs.write_reg(unit_status_addr(u), v);
        irq.write_unit_status(u, v);
      end
      default: begin
        env.regs.write_reg(unit_mask_addr(u), v);
        irq.write_unit_mask(u, v);
      end
    endcase
    check_regs("software", $urandom_range(ita_mdl_irq::UNITS - 1));
  endtask

  // Counts of the drops the model cannot time, read now (ingress overflow, buffer exhausted,
  // no descriptor).
  local task read_untimed(output longint unsigned n[3]);
    longint unsigned by;
    env.regs.read_cnt(ita_pkg::TBL_OBS_DROP_CNT, ita_pkg::DROP_ING_OVERFLOW, n[0], by);
    env.regs.read_cnt(ita_pkg::TBL_OBS_DROP_CNT, ita_pkg::DROP_BUF_EXHAUSTED, n[1], by);
    env.regs.read_cnt(ita_pkg::TBL_OBS_DROP_CNT, ita_pkg::DROP_NO_DESCRIPTOR, n[2], by);
  endtask

  // lossy: the phase's traffic may meet drops the model cannot time (their counts are read
  // before and after it); a directed phase sends one or two frames into an idle switch, where
  // none can occur (the counter check at the end confirms it).
  // Every phase starts with every status bit cleared and a random mask over the units (each
  // unit masked one time in three), so that events are seen masked and unmasked.
  local task begin_phase(bit lossy = 1'b0);
    bit [31:0] m;
    write_status('1);
    m = '0;
    for (int unsigned u = 0; u < ita_mdl_irq::UNITS; u++)
      if ($urandom_range(2) == 0) m |= ita_mdl_irq::unit_bits(u);
    write_mask(m);
    phase_start = env.sb.all.size();
    phase_lossy = lossy;
    if (lossy) read_untimed(untimed_base);
  endtask

  // Ends a phase: drains, then the model takes the events of the phase's frames and the
  // status is checked. extra: events the phase must have caused besides its frames' events.
  local task end_phase(string what, bit [31:0] extra = '0);
    bit ok;
    longint unsigned n[3];
    bit [31:0] ev;
    bit [31:0] opt;
    bit untimed;
    env.drain(6000, 64'd2_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
    if (phase_lossy) read_untimed(n);
    else n = untimed_base;
    untimed = (n[0] != untimed_base[0]) || (n[1] != untimed_base[1]) || (n[2] != untimed_base[2]);
    ev = extra;
    opt = '0;
    if (n[0] != untimed_base[0]) ev[ita_mdl_irq::EV_ING_DROP] = 1'b1;
    if (n[1] != untimed_base[1]) ev[ita_mdl_irq::EV_BM_EXHAUSTED] = 1'b1;
    if (n[2] != untimed_base[2]) ev[ita_mdl_irq::EV_BM_NO_PD] = 1'b1;
    for (int unsigned i = phase_start; i < env.sb.all.size(); i++) begin
      ita_mdl_expect x;
      bit [31:0] fe;
      x  = env.sb.all[i];
      fe = ita_mdl_irq::frame_events(x, env.cfg.cpu_port);
      // A frame predicted dropped is confirmed only when no untimed drop occurred in the phase
      // (such a drop may have taken it first); a frame not seen may have been taken by one.
      if (x.state == ita_mdl_expect::ST_RECEIVED ||
          (x.state == ita_mdl_expect::ST_DROPPED && !untimed))
        ev |= fe;
      else opt |= fe;
    end
    opt &= ~ev;
    irq.events(ev);
    check_regs(what, $urandom_range(ita_mdl_irq::UNITS - 1), opt);
    for (int unsigned b = 0; b < 8; b++) begin
      if (ev[b]) begin
        seen_events[b] = 1'b1;
        env.cov.sample_irq(b, irq.mask[b]);
      end
    end
    $display("%s: phase %s: events %08x (optional %08x), status %08x; core cycle %0d", name, what,
             ev, opt, irq.status, env.crif.core_cycle);
  endtask

  local function ita_frame host_frame(int unsigned src, int unsigned dst, int unsigned len);
    return ita_seq_fixed::udp_frame(env.new_id(), src, dst, len);
  endfunction

  local task phase_runt();
    ita_frame f;
    begin_phase();
    f = new();
    f.id = env.new_id();
    f.src_port = 0;
    repeat (20 + $urandom_range(30)) f.data.push_back(8'($urandom));
    f.stack_name = "runt";
    void'(env.send(f));
    end_phase("runt");
    write_status(32'h1 << ita_mdl_irq::EV_ING_DROP);
    check_regs("runt cleared", 1);
  endtask

  local task phase_rx_disabled();
    begin_phase();
    env.regs.write_reg(unit_mask_addr(1), '1);
    irq.write_unit_mask(1, '1);
    env.regs.set_port(1, 1'b0, 1'b1, env.cfg.max_frame);
    env.mdl.tbl.rx_en[1] = 1'b0;
    repeat (200) @(posedge env.crif.core_clk);
    void'(env.send(host_frame(1, 2, 100)));
    end_phase("receive disabled, unit masked");
    env.regs.set_port(1, 1'b1, 1'b1, env.cfg.max_frame);
    env.mdl.tbl.rx_en[1] = 1'b1;
    repeat (200) @(posedge env.crif.core_clk);
    env.regs.write_reg(unit_mask_addr(1), '0);
    irq.write_unit_mask(1, '0);
    check_regs("ingress unit unmasked", 1);
    env.regs.write_reg(unit_status_addr(1), '1);
    irq.write_unit_status(1, '1);
    check_regs("ingress unit cleared", 1);
  endtask

  local task phase_malformed();
    ita_hdr_stack hs;
    ita_frame f;
    begin_phase();
    hs = new();
    hs.da = ita_bridge_setup::host_mac(2, 0);
    hs.sa = ita_bridge_setup::host_mac(0, 0);
    hs.max_len = 512;
    hs.tag = env.new_id();
    hs.want_vlans = 0;
    hs.want_vid = ita_bridge_setup::VID_UNTAGGED;
    hs.want_l3 = 1'b1;
    hs.want_v4 = 1'b1;
    hs.herr = ita_hdr_stack::HERR_CHECKSUM;
    hs.fill_urandom();
    f = hs.to_frame();
    f.src_port = 0;
    void'(env.send(f));
    end_phase("malformed");
  endtask

  local task phase_trap();
    ita_frame f;
    begin_phase();
    f = host_frame(0, 1, 100);
    for (int unsigned b = 0; b < 6; b++)
      f.data[b] = 8'(ita_bridge_setup::MAC_TRAP >> (8 * (5 - b)));
    f.stack_name = "to the trap entry";
    void'(env.send(f));
    end_phase("trap");
  endtask

  local task phase_inject();
    ita_frame f;
    begin_phase();
    f = host_frame(0, 1, 80);
    f.src_port = env.cfg.cpu_port;
    f.inj_mode = ita_pkg::INJ_DIRECTED;
    f.inj_port = env.cfg.cpu_port;
    f.inj_queue = 0;
    f.stack_name = "inject directed to the CPU port";
    void'(env.send(f));
    f = host_frame(0, 1, 80);
    f.src_port = env.cfg.cpu_port;
    f.inj_mode = ita_pkg::INJ_DIRECTED;
    f.inj_port = env.cfg.cpu_port + 2;
    f.inj_queue = 0;
    f.stack_name = "inject bad header";
    void'(env.send(f));
    end_phase("inject");
  endtask

  local task phase_ta_timeout();
    bit [31:0] v;
    bit [31:0] ctrl;
    bit [ 1:0] resp;
    begin_phase();
    env.regs.write_reg(ita_regs_pkg::REG_TA_TIMEOUT, 32'd64);
    expect_reg("TA_TIMEOUT", ita_regs_pkg::REG_TA_TIMEOUT, 32'd64);
    env.regs.write_reg(ita_regs_pkg::REG_TA_INDEX, 32'd3);
    ctrl = '0;
    ctrl[ita_regs_pkg::TA_CTRL_TABLE_LSB+:ita_regs_pkg::TA_CTRL_TABLE_W] = TBL_NONE;
    env.axil.write(ita_regs_pkg::REG_TA_CTRL, ctrl, resp);
    if (resp != ita_regs_pkg::AXI_RESP_SLVERR)
      fail($sformatf("table access to table %02x: response %0d, expected SLVERR", TBL_NONE, resp));
    env.regs.read_reg(ita_regs_pkg::REG_TA_STATUS, v);
    if (!v[ita_regs_pkg::TA_STATUS_TIMEOUT_BIT] || v[ita_regs_pkg::TA_STATUS_DONE_BIT] ||
        v[ita_regs_pkg::TA_STATUS_ERR_BIT])
      fail($sformatf("TA_STATUS %08x after a timed-out access", v));
    for (int unsigned i = 0; i < 4; i++)
      expect_reg($sformatf("TA_RDATA%0d after a timeout", i),
                 ita_regs_pkg::REG_TA_RDATA0 + 16'(4 * i), '0);
    env.regs.write_reg(ita_regs_pkg::REG_TA_TIMEOUT, 32'd4096);
    end_phase("table-access timeout", 32'h1 << ita_mdl_irq::EV_TA_TIMEOUT);
  endtask

  local task phase_random();
    begin_phase(1'b1);
    for (int unsigned i = 0; i < frames; i++) begin
      if ($urandom_range(99) < 4) void'(env.send(seq.gen_inject()));
      else void'(env.send(seq.gen_frame($urandom_range(env.cfg.nports - 1))));
    end
    end_phase("random traffic");
  endtask

  local task phase_exhaust();
    int unsigned len;
    int unsigned n;
    int unsigned pos;
    longint unsigned t0;
    begin_phase(1'b1);
    // With the thresholds at their reset state each queue's excess would be dropped by
    // admission before the buffer is full.
    env.regs.adm_off();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].pause_en   = 1'b0;
      env.mon[p].pause_hold = 1'b1;
      env.drv[p].gap_mode   = ita_mac_driver::GAP_ZERO;
    end
    repeat (100) @(posedge env.crif.core_clk);
    pos = env.core_mon.ef_log.size();
    len = env.cfg.max_frame;
    n   = env.cfg.ncells / ((len + ita_cfg_pkg::CELL_B - 1) / ita_cfg_pkg::CELL_B) + 16;
    // From every MAC port but the mirror port (whose frames end in the replication drop)
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned src;
      int unsigned dst;
      src = i % (env.cfg.nports - 1);
      if (src >= bs.mirror_port) src++;
      dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      void'(env.send(host_frame(src, dst, len)));
    end
    t0 = env.crif.core_cycle;
    while (!env.drivers_idle() && env.crif.core_cycle - t0 < 2_000_000)
      @(posedge env.crif.core_clk);
    // Every frame must reach the buffer manager before the pauses are released (the last
    // frames still cross the ingress FIFOs and wait for the core bus after their last beat):
    // wait until no word has entered the parser for 1,000 cycles.
    begin
      longint unsigned w0;
      do begin
        w0 = env.core_mon.words;
        repeat (1000) @(posedge env.crif.core_clk);
      end while (env.core_mon.words != w0 && env.crif.core_cycle - t0 < 2_000_000);
    end
    repeat (500) @(posedge env.crif.core_clk);
    // A paused port gets no new scheduling decision (the scheduler chapter, "Pause"): no frame
    // to a MAC port may have been written into its egress FIFO meanwhile.
    begin
      int unsigned w;
      w = 0;
      for (int unsigned i = pos; i < env.core_mon.ef_log.size(); i++)
      if (env.core_mon.ef_log[i].port < env.cfg.nports) w++;
      if (w != 0) fail($sformatf("%0d frames written into the egress FIFOs of paused ports", w));
    end
    for (int unsigned p = 0; p < env.cfg.nports; p++) env.mon[p].pause_hold = 1'b0;
    // More cells were offered than the buffer holds while no frame could leave.
    end_phase("buffer exhaustion", 32'h1 << ita_mdl_irq::EV_BM_EXHAUSTED);
    env.regs.adm_reset();
  endtask

  virtual task body();
    reset_all(40, 20);
    init();
    env.axil.delay_max = 1;
    irq.reset();
    irq.events(32'h1 << ita_mdl_irq::EV_INIT_DONE);
    check_regs("after init", 0);
    env.cov.sample_irq(ita_mdl_irq::EV_INIT_DONE, 1'b1);
    // Unit 6 has no per-unit registers
    begin
      bit [31:0] v;
      env.regs.read_reg(unit_status_addr(ita_mdl_irq::UNITS), v, 1'b1);
      env.regs.write_reg(unit_mask_addr(ita_mdl_irq::UNITS), 32'h1, 1'b1);
    end
    for (int unsigned i = 0; i < sw_ops; i++) sw_op();
    write_status('1);
    write_mask('0);
    check_regs("cleared and unmasked", 0);
    $display("%s: software part done at core cycle %0d", name, env.crif.core_cycle);
    bs = new();
    bs.mirror_port = env.cfg.nports - 1;
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.write_maps = 1'b0;
    seq = new(env, bs);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.regs.set_port(p, 1'b1, 1'b1, env.cfg.max_frame);
      env.drv[p].gap_mode  = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max  = edge_cfg ? 16 : 48;
      env.mon[p].ready_pct = 80 + $urandom_range(20);
      env.mon[p].pause_en  = 1'b0;
    end
    bs.apply(env);
    env.mdl.lossy = 1'b1;
    check_regs("configured", 3);
    $display("%s: configured at core cycle %0d", name, env.crif.core_cycle);
    phase_runt();
    phase_rx_disabled();
    phase_malformed();
    phase_trap();
    phase_inject();
    phase_ta_timeout();
    phase_random();
    if (exhaust != 0) phase_exhaust();
    else $display("%s: buffer exhaustion phase not run (+exhaust=0)", name);
    if (irq.status[ita_mdl_irq::EV_PED_UNDERRUN]) fail("the transmit underrun bit was set");
    $display("%s: event bits seen set by their events: %08x", name, seen_events);
    env.sb.finish();
    check_counters(1'b0);
  endtask
endclass : ita_test_interrupts
