// ita_test_driver: the C driver of sw/ (ita_esw_drv.c, through DPI-C: ita_test_driver_dpi.c)
// on the whole switch, and the register header against the RTL packages.
//
// 1. Header check: every register address and constant of the register package, every table
//    id, drop reason, trap reason and interrupt event bit of the interface package, and the
//    observability unit's snapshot index bit and histogram sizes, against the value of the
//    same name in the C header (ita_hdr_value); a name missing from the header or a
//    different value fails.
// 2. Bring-up by the driver: ita_probe (ID, then STATUS.INIT_DONE), ita_port_enable on every
//    MAC port. The bridging tables come from ita_bridge_setup (register layer); one more
//    static MAC entry (MAC_DRV, default VLAN, to port DST_PORT) is written by the driver
//    (ita_mac_write) at the place the exact-match chapter gives it (taken from the model's
//    tables, which also learn the entry).
// 3. Phase 1: frames between hosts and to MAC_DRV, checked by the scoreboard (a frame to
//    MAC_DRV must leave on DST_PORT); every port, queue and drop counter read by the driver
//    and compared with the model's counts; every histogram bin read and cleared by the
//    driver: the bins of a queue sum to its dequeues in the phase (model).
// 4. Snapshot by the driver (ita_snapshot) on the idle switch: COUNT 1, COPY_BUSY 0 once the
//    background copy has had its idle cycles, every snapshot counter (ita_counter_snap) equal
//    to the model's count of phase 1.
// 5. Phase 2 with every bin edge at 0 (ita_hist_edge): afterwards the snapshot still equals
//    phase 1's counts, the live counters equal the model's, and every dequeue of phase 2 is
//    in bin 7 of its queue (latency at or above every edge), bins 0 to 6 are 0.
// 6. Phase 3: a snapshot while frames flow; afterwards each snapshot counter lies between
//    the live count read before the request and the final count (the model's), and the
//    snapshot count is 2. The exact value at the snapshot cycle is not predicted here.
// Watermarks (ita_watermark), after each phase, read and cleared: on the drained switch every
// queue and the buffer hold 0 cells now; a queue without enqueues in the phase (model) has a
// highest occupancy of 0; the buffer's highest occupancy is at least every queue's, and not 0
// when frames were enqueued. The exact highest values are not predicted here (a frame that
// an empty queue passes straight to its dequeue may never show in the queue's occupancy).
// 7. A traced inject frame read back through the driver's tracer functions (ita_trace_ctrl,
//    ita_trace_status, ita_trace_read) against the model's records (traced_frame()).
// Read only (answer OKAY, values not checked): the counters of the replicator and of the
// exact-match maintenance, which the frames of this test do not produce.
// Plusargs: +frames=N per phase (default 200).
import "DPI-C" function int ita_dpi_cmd(
  input int op,
  input int a0,
  input int a1,
  input int a2,
  input int a3,
  input int a4,
  input int a5,
  input int a6,
  input int a7
);
import "DPI-C" function int ita_dpi_wait(
  output int is_wr,
  output int addr,
  output int wdata
);
import "DPI-C" function void ita_dpi_reply(
  input int err,
  input int rdata
);
import "DPI-C" function int ita_dpi_result(
  output longint r0,
  output longint r1,
  output longint r2
);
import "DPI-C" function void ita_dpi_stop();
import "DPI-C" function int ita_hdr_value(
  input string name,
  output int value
);

class ita_test_driver extends ita_test_base;
  // Driver calls (ita_test_driver_dpi.c)
  localparam int CMD_PROBE = 1;
  localparam int CMD_PORT_ENABLE = 2;
  localparam int CMD_MAC_WRITE = 3;
  localparam int CMD_PORT_CNT = 4;
  localparam int CMD_Q_CNT = 5;
  localparam int CMD_DROP_CNT = 6;
  localparam int CMD_SNAPSHOT = 7;
  localparam int CMD_SNAP_STATUS = 8;
  localparam int CMD_SNAP_CNT = 9;
  localparam int CMD_HIST_EDGE = 10;
  localparam int CMD_HIST_BIN = 11;
  localparam int CMD_WM = 12;
  localparam int CMD_EM_CNT = 13;
  localparam int CMD_MC_CNT = 14;
  localparam int CMD_MC_DROP_CNT = 15;
  localparam int CMD_TRC_CTRL = 16;
  localparam int CMD_TRC_STATUS = 17;
  localparam int CMD_TRC_READ = 18;
  localparam int WM_BUFFER = 'hFFFF;
  localparam bit [47:0] MAC_DRV = 48'h02_d0_00_00_00_01;
  localparam int unsigned DST_PORT = 1;

  int unsigned frames;
  ita_bridge_setup bs;
  int unsigned hdr_checked;
  longint unsigned hbin[int unsigned][8];  // histogram bins as read_hist() last read them

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("driver", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    hdr_checked = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driver calls: the driver's register accesses are performed on the AXI4-Lite master
  // ---------------------------------------------------------------------------------------
  task automatic drv_call(int op, int a[8], output int rc, output longint r[3]);
    int is_wr;
    int addr;
    int wdata;
    if (ita_dpi_cmd(op, a[0], a[1], a[2], a[3], a[4], a[5], a[6], a[7]) != 0) begin
      fail($sformatf("driver call %0d could not start", op));
      rc = -100;
      r  = '{0, 0, 0};
      return;
    end
    while (ita_dpi_wait(
        is_wr, addr, wdata
    ) != 0) begin
      bit [ 1:0] resp;
      bit [31:0] rdata;
      if (is_wr != 0) begin
        env.axil.write(16'(addr), 32'(wdata), resp);
        rdata = '0;
      end else begin
        env.axil.read(16'(addr), rdata, resp);
      end
      ita_dpi_reply((resp == ita_regs_pkg::AXI_RESP_SLVERR) ? 1 : 0, int'(rdata));
    end
    rc = ita_dpi_result(r[0], r[1], r[2]);
  endtask

  task automatic call_ok(string what, int op, int a[8], output longint r[3]);
    int rc;
    drv_call(op, a, rc, r);
    if (rc != 0) fail($sformatf("driver %s: return code %0d", what, rc));
  endtask

  // ---------------------------------------------------------------------------------------
  // 1. Register header against the RTL packages
  // ---------------------------------------------------------------------------------------
  local function void hdr(string n, longint unsigned v);
    int hv;
    hdr_checked++;
    if (ita_hdr_value(n, hv) == 0) begin
      fail($sformatf("header: ITA_%s missing (RTL value 0x%0h)", n, v));
    end else if (32'(hv) != 32'(v)) begin
      fail($sformatf("header: ITA_%s = 0x%08h, RTL 0x%08h", n, 32'(hv), 32'(v)));
    end
  endfunction

  local function void header_check();
    ita_pkg::table_id_e t;
    ita_pkg::drop_reason_e d;
    ita_pkg::trap_reason_e tr;
    ita_pkg::irq_bit_e ib;
    ita_pkg::em_evt_e ev;
    ita_pkg::trc_stage_e st;
    hdr("REG_ID", ita_regs_pkg::REG_ID);
    hdr("REG_VERSION", ita_regs_pkg::REG_VERSION);
    hdr("REG_CONFIG0", ita_regs_pkg::REG_CONFIG0);
    hdr("REG_CONFIG1", ita_regs_pkg::REG_CONFIG1);
    hdr("REG_CONFIG2", ita_regs_pkg::REG_CONFIG2);
    hdr("REG_STATUS", ita_regs_pkg::REG_STATUS);
    hdr("REG_SCRATCH", ita_regs_pkg::REG_SCRATCH);
    hdr("REG_TS_LO", ita_regs_pkg::REG_TS_LO);
    hdr("REG_TS_HI", ita_regs_pkg::REG_TS_HI);
    hdr("REG_ROUTER_MAC_LO", ita_regs_pkg::REG_ROUTER_MAC_LO);
    hdr("REG_ROUTER_MAC_HI", ita_regs_pkg::REG_ROUTER_MAC_HI);
    hdr("REG_TA_CTRL", ita_regs_pkg::REG_TA_CTRL);
    hdr("REG_TA_INDEX", ita_regs_pkg::REG_TA_INDEX);
    hdr("REG_TA_TIMEOUT", ita_regs_pkg::REG_TA_TIMEOUT);
    hdr("REG_TA_STATUS", ita_regs_pkg::REG_TA_STATUS);
    hdr("REG_TA_WDATA0", ita_regs_pkg::REG_TA_WDATA0);
    hdr("REG_TA_WDATA1", ita_regs_pkg::REG_TA_WDATA1);
    hdr("REG_TA_WDATA2", ita_regs_pkg::REG_TA_WDATA2);
    hdr("REG_TA_WDATA3", ita_regs_pkg::REG_TA_WDATA3);
    hdr("REG_TA_RDATA0", ita_regs_pkg::REG_TA_RDATA0);
    hdr("REG_TA_RDATA1", ita_regs_pkg::REG_TA_RDATA1);
    hdr("REG_TA_RDATA2", ita_regs_pkg::REG_TA_RDATA2);
    hdr("REG_TA_RDATA3", ita_regs_pkg::REG_TA_RDATA3);
    hdr("REG_IRQ_SUMMARY", ita_regs_pkg::REG_IRQ_SUMMARY);
    hdr("REG_IRQ_STATUS", ita_regs_pkg::REG_IRQ_STATUS);
    hdr("REG_IRQ_MASK", ita_regs_pkg::REG_IRQ_MASK);
    hdr("REG_IRQ_PENDING", ita_regs_pkg::REG_IRQ_PENDING);
    hdr("REG_IRQ_SET", ita_regs_pkg::REG_IRQ_SET);
    hdr("REG_IRQ_UNIT_BASE", ita_regs_pkg::REG_IRQ_UNIT_BASE);
    hdr("REG_IRQ_UNIT_STRIDE", ita_regs_pkg::REG_IRQ_UNIT_STRIDE);
    hdr("REG_IRQ_UNIT_MASK_OFF", ita_regs_pkg::REG_IRQ_UNIT_MASK_OFF);
    hdr("REG_PORT_BASE", ita_regs_pkg::REG_PORT_BASE);
    hdr("REG_PORT_STRIDE", ita_regs_pkg::REG_PORT_STRIDE);
    hdr("REG_PORT_CTRL_OFF", ita_regs_pkg::REG_PORT_CTRL_OFF);
    hdr("REG_PORT_MAX_LEN_OFF", ita_regs_pkg::REG_PORT_MAX_LEN_OFF);
    hdr("ID_VALUE", ita_regs_pkg::ID_VALUE);
    hdr("VERSION_MAJOR", ita_regs_pkg::VERSION_MAJOR);
    hdr("VERSION_MINOR", ita_regs_pkg::VERSION_MINOR);
    hdr("TA_DATA_WORDS", ita_regs_pkg::TA_DATA_WORDS);
    hdr("TA_TIMEOUT_RESET", ita_regs_pkg::TA_TIMEOUT_RESET);
    hdr("IRQ_MASK_RESET", ita_regs_pkg::IRQ_MASK_RESET);
    hdr("PORT_CTRL_RESET", ita_regs_pkg::PORT_CTRL_RESET);
    hdr("NUM_IRQ_UNITS", ita_regs_pkg::NUM_IRQ_UNITS);
    hdr("NUM_DROP_REASONS", ita_pkg::NUM_DROP_REASONS);
    hdr("TA_STATUS_TAG_LSB", ita_regs_pkg::TA_STATUS_TAG_LSB);
    hdr("TA_STATUS_TAG_MASK", (64'd1 << ita_regs_pkg::TA_STATUS_TAG_W) - 1);
    hdr("TA_CTRL_WR_BIT", 64'd1 << ita_regs_pkg::TA_CTRL_WR_BIT);
    hdr("TA_CTRL_CLR_BIT", 64'd1 << ita_regs_pkg::TA_CTRL_CLR_BIT);
    hdr("TA_INDEX_MASK", (64'd1 << ita_regs_pkg::TA_INDEX_FIELD_W) - 1);
    hdr("TA_TIMEOUT_MASK", (64'd1 << ita_regs_pkg::TA_TIMEOUT_W) - 1);
    hdr("STATUS_INIT_DONE_BIT", 64'd1 << ita_regs_pkg::STATUS_INIT_DONE_BIT);
    hdr("PORT_CTRL_RX_EN_BIT", 64'd1 << ita_regs_pkg::PORT_CTRL_RX_EN_BIT);
    hdr("PORT_CTRL_TX_EN_BIT", 64'd1 << ita_regs_pkg::PORT_CTRL_TX_EN_BIT);
    hdr("IRQ_SUMMARY_ANY_BIT", 64'd1 << ita_regs_pkg::IRQ_SUMMARY_ANY_BIT);
    hdr("IRQ_BITS_CTL", ita_regs_pkg::IRQ_BITS_CTL);
    hdr("IRQ_BITS_ING", ita_regs_pkg::IRQ_BITS_ING);
    hdr("IRQ_BITS_PRS", ita_regs_pkg::IRQ_BITS_PRS);
    hdr("IRQ_BITS_RSV", ita_regs_pkg::IRQ_BITS_RSV);
    hdr("IRQ_BITS_BM", ita_regs_pkg::IRQ_BITS_BM);
    hdr("IRQ_BITS_PED", ita_regs_pkg::IRQ_BITS_PED);
    hdr("IRQ_BITS_EM", ita_regs_pkg::IRQ_BITS_EM);
    hdr("IRQ_BITS_LPM", ita_regs_pkg::IRQ_BITS_LPM);
    hdr("IRQ_BITS_OBS", ita_regs_pkg::IRQ_BITS_OBS);
    hdr("IRQ_BITS_MCR", ita_regs_pkg::IRQ_BITS_MCR);
    hdr("OBS_SNAP", 64'd1 << ita_obs_pkg::OBS_SNAP_BIT);
    hdr("HIST_BINS", ita_obs_pkg::HIST_BINS);
    hdr("HIST_EDGES", ita_obs_pkg::HIST_EDGES);
    // Every member of the enumerations, by its own name
    t = t.first();
    forever begin
      hdr(t.name(), t);
      if (t == t.last()) break;
      t = t.next();
    end
    d = d.first();
    forever begin
      hdr(d.name(), d);
      if (d == d.last()) break;
      d = d.next();
    end
    tr = tr.first();
    forever begin
      hdr(tr.name(), tr);
      if (tr == tr.last()) break;
      tr = tr.next();
    end
    ib = ib.first();
    forever begin
      hdr(ib.name(), 64'd1 << ib);
      if (ib == ib.last()) break;
      ib = ib.next();
    end
    ev = ev.first();
    forever begin
      hdr(ev.name(), ev);
      if (ev == ev.last()) break;
      ev = ev.next();
    end
    st = st.first();
    forever begin
      hdr(st.name(), st);
      if (st == st.last()) break;
      st = st.next();
    end
    hdr("NUM_TRC_STAGES", ita_pkg::NUM_TRC_STAGES);
    $display("%s: register header: %0d names compared with the RTL packages", name, hdr_checked);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------
  // An Ethernet / IPv4 / UDP frame from host 0 of port src to MAC address da, untagged.
  local function ita_frame frame_to(int unsigned src, bit [47:0] da, int unsigned len);
    ita_hdr_stack hs;
    ita_frame f;
    hs = new();
    hs.n_vlan = 0;
    hs.n_mpls = 0;
    hs.l3 = ita_hdr_stack::L3_IPV4;
    hs.ipv4_opt_words = 0;
    hs.ipv4_frag = 1'b0;
    hs.n_ext = 0;
    hs.l4 = ita_hdr_stack::L4_UDP;
    hs.herr = ita_hdr_stack::HERR_NONE;
    hs.dscp = 6'd0;
    hs.ecn = 2'd0;
    hs.ttl = 8'd64;
    hs.ip4_src = $urandom;
    hs.ip4_dst = $urandom;
    hs.sport = 16'($urandom);
    hs.dport = 16'($urandom);
    hs.da = da;
    hs.sa = ita_bridge_setup::host_mac(src, 0);
    hs.tag = env.new_id();
    hs.build(len);
    f = hs.to_frame();
    f.src_port = src;
    return f;
  endfunction

  // n frames: a quarter to MAC_DRV from ports other than DST_PORT, the rest between hosts.
  local task send_frames(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned src;
      int unsigned dst;
      int unsigned len;
      src = $urandom_range(env.cfg.nports - 1);
      len = $urandom_range(60, 400);
      if (i % 4 == 0) begin
        if (src == DST_PORT) src = (DST_PORT + 1) % env.cfg.nports;
        void'(env.send(frame_to(src, MAC_DRV, len)));
      end else begin
        dst = (src + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
        void'(env.send(frame_to(src, ita_bridge_setup::host_mac(dst, 0), len)));
      end
    end
  endtask

  // Drains the traffic and builds the model's counts from the fates of every frame so far.
  local task phase_drain(string what);
    bit ok;
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
    env.sb.finish();
  endtask

  // ---------------------------------------------------------------------------------------
  // Counters through the driver
  // ---------------------------------------------------------------------------------------
  // Every port, queue and drop counter, live (snap = 0) or the snapshot copy (snap = 1).
  local task read_all(ita_mdl_counters dut, bit snap);
    longint r[3];
    int a[8];
    dut.clear();
    for (int unsigned p = 0; p <= env.cfg.nports; p++) begin
      for (int unsigned dir = 0; dir < 2; dir++) begin
        if (snap) begin
          a = '{int'(ita_pkg::TBL_OBS_PORT_CNT), int'(dir * 16 + p), 0, 0, 0, 0, 0, 0};
          call_ok("ita_counter_snap port", CMD_SNAP_CNT, a, r);
        end else begin
          a = '{int'(dir), int'(p), 0, 0, 0, 0, 0, 0};
          call_ok("ita_port_counter", CMD_PORT_CNT, a, r);
        end
        if (dir == 0) dut.rx[p] = '{r[0], r[1]};
        else dut.tx[p] = '{r[0], r[1]};
      end
    end
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      for (int unsigned k = 0; k < 3; k++) begin
        if (snap) begin
          a = '{int'(ita_pkg::TBL_OBS_Q_CNT), int'(k * 128 + q), 0, 0, 0, 0, 0, 0};
          call_ok("ita_counter_snap queue", CMD_SNAP_CNT, a, r);
        end else begin
          a = '{int'(k), int'(q), 0, 0, 0, 0, 0, 0};
          call_ok("ita_queue_counter", CMD_Q_CNT, a, r);
        end
        if (k == 0) dut.enq[q] = '{r[0], r[1]};
        else if (k == 1) dut.deq[q] = '{r[0], r[1]};
        else dut.qdrop[q] = '{r[0], r[1]};
      end
    end
    for (int unsigned rs = 0; rs < ita_pkg::NUM_DROP_REASONS; rs++) begin
      if (snap) begin
        a = '{int'(ita_pkg::TBL_OBS_DROP_CNT), int'(rs), 0, 0, 0, 0, 0, 0};
        call_ok("ita_counter_snap drop", CMD_SNAP_CNT, a, r);
      end else begin
        a = '{int'(rs), 0, 0, 0, 0, 0, 0, 0};
        call_ok("ita_drop_counter", CMD_DROP_CNT, a, r);
      end
      dut.drop[rs] = '{r[0], r[1]};
    end
  endtask

  // Compares two readings field by field (exact); returns the mismatches.
  local function int unsigned same(string what, ita_mdl_counters x, ita_mdl_counters y);
    int unsigned bad;
    bad = 0;
    foreach (x.rx[i]) if (x.rx[i] != y.rx[i] || x.tx[i] != y.tx[i]) bad++;
    foreach (x.enq[i])
    if (x.enq[i] != y.enq[i] || x.deq[i] != y.deq[i] || x.qdrop[i] != y.qdrop[i]) bad++;
    foreach (x.drop[i]) if (x.drop[i] != y.drop[i]) bad++;
    if (bad != 0) fail($sformatf("%s: %0d counter entries differ", what, bad));
    return bad;
  endfunction

  // x within [lo, hi] for every entry (packets and bytes); returns the violations.
  local function int unsigned between(string what, ita_mdl_counters lo, ita_mdl_counters x,
                                      ita_mdl_counters hi);
    int unsigned bad;
    bad = 0;
    foreach (x.rx[i]) begin
      if (x.rx[i].pkts < lo.rx[i].pkts || x.rx[i].pkts > hi.rx[i].pkts) bad++;
      if (x.tx[i].pkts < lo.tx[i].pkts || x.tx[i].pkts > hi.tx[i].pkts) bad++;
      if (x.rx[i].bytes < lo.rx[i].bytes || x.rx[i].bytes > hi.rx[i].bytes) bad++;
      if (x.tx[i].bytes < lo.tx[i].bytes || x.tx[i].bytes > hi.tx[i].bytes) bad++;
    end
    foreach (x.enq[i]) begin
      if (x.enq[i].pkts < lo.enq[i].pkts || x.enq[i].pkts > hi.enq[i].pkts) bad++;
      if (x.deq[i].pkts < lo.deq[i].pkts || x.deq[i].pkts > hi.deq[i].pkts) bad++;
    end
    if (bad != 0) fail($sformatf("%s: %0d counter entries outside their bounds", what, bad));
    return bad;
  endfunction

  // The model's counts as a reading of their own (a copy).
  local function ita_mdl_counters model_copy();
    ita_mdl_counters m;
    m = new(env.cfg);
    m.rx = env.mdl.cnt.rx;
    m.tx = env.mdl.cnt.tx;
    m.enq = env.mdl.cnt.enq;
    m.deq = env.mdl.cnt.deq;
    m.qdrop = env.mdl.cnt.qdrop;
    m.drop = env.mdl.cnt.drop;
    return m;
  endfunction

  // Histogram of every queue read and cleared; hbin[q][b].
  local task read_hist();
    longint r[3];
    int a[8];
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      for (int unsigned b = 0; b < 8; b++) begin
        a = '{int'(q), int'(b), 1, 0, 0, 0, 0, 0};
        call_ok("ita_hist_bin", CMD_HIST_BIN, a, r);
        hbin[q][b] = r[0];
      end
    end
  endtask

  // Watermarks of every queue and of the buffer, read and cleared, against the enqueues of
  // the phase (enq_now - enq_before per queue, from the model).
  local task check_wm(string what, longint unsigned enq_before[int unsigned]);
    longint r[3];
    int a[8];
    longint unsigned qmax;
    longint unsigned nsum;
    qmax = 0;
    nsum = 0;
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      longint unsigned n;
      a = '{int'(q), 1, 0, 0, 0, 0, 0, 0};
      call_ok("ita_watermark", CMD_WM, a, r);
      n = env.mdl.cnt.enq[q].pkts - enq_before[q];
      if (r[1] != 0) fail($sformatf("%s: queue %0d holds %0d cells drained", what, q, r[1]));
      nsum += n;
      if (n == 0 && r[0] != 0)
        fail($sformatf("%s: queue %0d: no enqueue, highest occupancy %0d", what, q, r[0]));
      if (r[0] > qmax) qmax = r[0];
    end
    a = '{WM_BUFFER, 1, 0, 0, 0, 0, 0, 0};
    call_ok("ita_watermark buffer", CMD_WM, a, r);
    if (r[1] != 0) fail($sformatf("%s: the buffer holds %0d cells drained", what, r[1]));
    if (r[0] < qmax)
      fail($sformatf("%s: buffer highest occupancy %0d below a queue's %0d", what, r[0], qmax));
    if (nsum > 0 && r[0] == 0)
      fail($sformatf("%s: %0d frames enqueued, buffer highest occupancy 0", what, nsum));
    $display("%s: watermarks: highest queue %0d cells, buffer %0d cells", what, qmax, r[0]);
  endtask

  task automatic snap_status(output int busy, output int count);
    longint r[3];
    int a[8];
    a = '{0, 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_snapshot_status", CMD_SNAP_STATUS, a, r);
    busy  = int'(r[0]);
    count = int'(r[1]);
  endtask

  // 7. A traced frame read back through the driver (chapter "Packet tracer"): the tracer
  // cleared and enabled in stop mode (ita_trace_ctrl), one inject frame with the trace flag
  // in pipeline mode as if received on a MAC port, to MAC_DRV, drained; the status
  // (ita_trace_status): WPTR and WRITTEN the model's record count, COMPLETE 1, nothing lost;
  // every slot below WPTR read by ita_trace_read and compared with the model's records
  // (ita_mdl_trace::compare).
  local task traced_frame();
    longint r[3];
    int a[8];
    ita_frame f;
    ita_mdl_expect x;
    ita_mdl_trace_rec exp[$];
    ita_mdl_trace_rec got[$];
    string msgs[$];
    int unsigned n;
    int unsigned src;
    src = (DST_PORT + 1) % env.cfg.nports;
    a   = '{1, 0, 1, 0, 0, 0, 0, 0};
    call_ok("ita_trace_ctrl", CMD_TRC_CTRL, a, r);
    f = frame_to(src, MAC_DRV, 120);
    f.src_port = env.cfg.cpu_port;
    f.inj_mode = ita_pkg::INJ_PIPELINE;
    f.inj_port = src;
    f.inj_queue = 0;
    f.trace = 1'b1;
    f.trace_id = 16'h5a01;
    x = env.send(f);
    phase_drain("traced frame");
    env.mdl.trc.records(x, exp);
    a = '{0, 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_trace_status", CMD_TRC_STATUS, a, r);
    n = int'(r[0] & 'hffff);
    $display("%s: traced frame: %0d records predicted; WPTR %0d WRITTEN %0d COMPLETE %0d %s", name,
             exp.size(), n, r[1] & 'hffff_ffff, r[1] >> 32,
             $sformatf("LOST_FULL %0d LOST_BUSY %0d", r[2] & 'hffff_ffff, r[2] >> 32));
    if (n != exp.size() || (r[1] & 'hffff_ffff) != exp.size() || (r[1] >> 32) != 1 || r[2] != 0)
      fail("traced frame: tracer status differs from the model's records");
    for (int unsigned s = 0; s < n && s < env.cfg.cfg.TRACE_RECORDS; s++) begin
      bit [127:0] w;
      a = '{int'(s), 0, 0, 0, 0, 0, 0, 0};
      call_ok("ita_trace_read", CMD_TRC_READ, a, r);
      w = '0;
      w[63:0] = r[0];
      w[79:64] = r[1][15:0];
      w[83:80] = r[1][19:16];
      w[84] = r[1][20];
      w[85] = r[1][21];
      w[127:96] = r[2][31:0];
      if (!w[85]) fail($sformatf("traced frame: slot %0d reads VALID 0", s));
      got.push_back(ita_mdl_trace_rec::from_word(w, s));
    end
    if (env.mdl.trc.compare(exp, got, msgs) != 0) begin
      foreach (msgs[i]) $display("%s: traced frame: %s", name, msgs[i]);
      fail("traced frame: records read by the driver differ from the model's");
    end
  endtask

  // ---------------------------------------------------------------------------------------
  virtual task body();
    longint r[3];
    int a[8];
    ita_mdl_counters dut;
    ita_mdl_counters snap1;
    ita_mdl_counters live2;
    ita_mdl_counters m1;
    longint unsigned deq_before[int unsigned];
    longint unsigned enq0[int unsigned];
    longint unsigned enq1[int unsigned];
    int busy;
    int count;
    ita_pkg::table_id_e tbl;
    int unsigned idx;
    bit ok;

    header_check();
    reset_all(40, 20);
    // 2. Bring-up through the driver (the master idle first, as init() has it)
    env.axil.reset_signals();
    repeat (20) @(posedge env.crif.ctrl_clk);
    a = '{20000, 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_probe", CMD_PROBE, a, r);
    init();
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      a = '{int'(p), 1, 1, 0, 0, 0, 0, 0};
      call_ok("ita_port_enable", CMD_PORT_ENABLE, a, r);
      env.mdl.tbl.rx_en[p] = 1'b1;
      env.mdl.tbl.tx_en[p] = 1'b1;
    end
    // Random gaps keep the offered load below the core bus of Lab-min, so that no frame is
    // lost to an ingress overflow, which the model cannot time.
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max = 40;
    end
    bs = new();
    bs.randomize_tc = 1'b0;
    bs.apply(env);
    env.regs.alloc_mac(ita_mdl_tables::mac_key(ita_bridge_setup::VID_UNTAGGED, MAC_DRV), tbl, idx,
                       ok);
    if (!ok) fail("no place for the driver's MAC entry");
    a = '{
        int'(tbl),
        int'(idx),
        int'(MAC_DRV[47:32]),
        int'(MAC_DRV[31:0]),
        int'(ita_bridge_setup::VID_UNTAGGED),
        int'(ita_pkg::EMD_PORT),
        int'(DST_PORT),
        1
    };
    call_ok("ita_mac_write", CMD_MAC_WRITE, a, r);
    env.mdl.tbl.set_mac(ita_bridge_setup::VID_UNTAGGED, MAC_DRV, ita_pkg::EMD_PORT, DST_PORT);
    repeat (100) @(posedge env.crif.core_clk);
    // Watermarks from here on: cleared, with no frame yet
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) enq0[q] = 0;
    check_wm("before traffic", enq0);

    // 3. Phase 1
    send_frames(frames);
    phase_drain("phase 1");
    dut = new(env.cfg);
    read_all(dut, 1'b0);
    if (env.sb.check_counters(dut, 1'b1) != 0) fail("phase 1: counters differ from the model");
    read_hist();
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      longint unsigned s;
      s = 0;
      for (int unsigned b = 0; b < 8; b++) s += hbin[q][b];
      if (s != env.mdl.cnt.deq[q].pkts)
        fail($sformatf(
             "phase 1: queue %0d: histogram holds %0d dequeues, model %0d",
             q,
             s,
             env.mdl.cnt.deq[q].pkts
             ));
      deq_before[q] = env.mdl.cnt.deq[q].pkts;
    end
    m1 = model_copy();
    check_wm("phase 1", enq0);
    foreach (env.mdl.cnt.enq[q]) enq1[q] = env.mdl.cnt.enq[q].pkts;

    // 4. Snapshot on the idle switch
    a = '{0, 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_snapshot", CMD_SNAPSHOT, a, r);
    repeat (2000) @(posedge env.crif.core_clk);
    snap_status(busy, count);
    if (count != 1 || busy != 0)
      fail($sformatf("snapshot status: count %0d busy %0d, expected 1 and 0", count, busy));
    snap1 = new(env.cfg);
    read_all(snap1, 1'b1);
    void'(same("snapshot of the idle switch against the model", snap1, m1));

    // 5. Phase 2 with every bin edge at 0
    for (int unsigned e = 0; e < 7; e++) begin
      a = '{int'(e), 0, 0, 0, 0, 0, 0, 0};
      call_ok("ita_hist_edge", CMD_HIST_EDGE, a, r);
    end
    send_frames(frames);
    phase_drain("phase 2");
    dut = new(env.cfg);
    read_all(dut, 1'b1);
    void'(same("snapshot after phase 2 against the model after phase 1", dut, m1));
    dut = new(env.cfg);
    read_all(dut, 1'b0);
    if (env.sb.check_counters(dut, 1'b1) != 0) fail("phase 2: counters differ from the model");
    read_hist();
    for (int unsigned q = 0; q < env.cfg.total_queues(); q++) begin
      longint unsigned n2;
      n2 = env.mdl.cnt.deq[q].pkts - deq_before[q];
      for (int unsigned b = 0; b < 7; b++)
      if (hbin[q][b] != 0)
        fail($sformatf("phase 2: queue %0d bin %0d holds %0d", q, b, hbin[q][b]));
      if (hbin[q][7] != n2)
        fail($sformatf("phase 2: queue %0d bin 7 holds %0d, model dequeues %0d", q, hbin[q][7], n2
             ));
    end
    check_wm("phase 2", enq1);

    // 6. Phase 3: a snapshot while frames flow
    live2 = dut;
    send_frames(frames);
    repeat (300) @(posedge env.crif.core_clk);
    a = '{0, 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_snapshot", CMD_SNAPSHOT, a, r);
    phase_drain("phase 3");
    dut = new(env.cfg);
    read_all(dut, 1'b1);
    void'(between("snapshot under traffic", live2, dut, model_copy()));
    snap_status(busy, count);
    if (count != 2) fail($sformatf("snapshot status: count %0d, expected 2", count));
    traced_frame();
    check_counters(1'b1);

    // Counters that the frames of this test do not produce: the driver's reads answer OKAY.
    a = '{int'(ita_pkg::EMEV_LEARN_INSERT), 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_em_counter", CMD_EM_CNT, a, r);
    a = '{0, 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_mc_counter", CMD_MC_CNT, a, r);
    a = '{int'(ita_pkg::DROP_EMPTY_GROUP), 0, 0, 0, 0, 0, 0, 0};
    call_ok("ita_mc_drop_counter", CMD_MC_DROP_CNT, a, r);
    ita_dpi_stop();
  endtask
endclass : ita_test_driver
