// ita_test_flood_order: arrival order per ingress port and egress queue between flooded frames'
// copies and unicast frames of one ingress port (the architecture chapter, "Ordering and flow
// control": frames from one ingress port to one egress queue leave in arrival order; the
// buffer manager chapter, "Order").
//
// Setup: the bridging configuration without floods, one host per port (station S = host 0 of
// port 1, a static entry to port 1), every frame in queue 0 (traffic classes zero); the flood
// group of the untagged VLAN (every port a member) lists ports 2 to NPORTS - 1 twice and then
// port 1 (Edge-switch 13 entries, Lab-min 5); admission thresholds off (ALPHA 0, RESERVE 0,
// read back), so no copy may be lost. Egress tready always, no pause.
// Phase 1: port 0 sends FRAMES frames with tvalid held high from frame to frame, 64 to 192
// bytes: even frames to unknown unicast addresses (flooded, one copy at port 1 and two at each
// of ports 2 and up), odd frames to S. Phase 2 (frames decided for the table their lookups
// saw, the exact-match chapter's order of a write against a lookup): (a) port 0 sends FRAMES
// 64-byte frames to station D, unknown at the start (flooded); after the twentieth has been
// sent, D is written as a static entry to port 1 (then unicast); (b) station M has an entry to
// port 1 with the mirror flag (mirror destination port 2, queue 0); port 0 sends FRAMES
// 64-byte frames to M; after a quarter of them the entry is written again with the mirror
// flag clear (M's frames then bypass the replicator), after half with the flag set, after
// three quarters clear again. Phase 3: phase 1's traffic again. In phases 2b and 3 port 2
// also sends FRAMES 64-byte frames (0 to BG_IDLE_MAX idle beats apart) to a group of
// BG_ENTRIES list entries that are all for port 2 with the ingress port excluded: each takes
// one replicator cycle per entry and leaves no copy (DROP_EMPTY_GROUP), so the replicator is
// busy with another port's frames while port 0's flow, without loading any egress port.
// Checks: the scoreboard (every copy byte for byte, nothing lost: the run is not lossy); the
// order check here: the scoreboard keeps unicast and replicated copies in separate order
// lists, so this test checks arrival order itself, per egress port, queue and ingress port,
// over every received copy of every phase, from the number of frames each port had delivered
// before it (ita_mdl_copy::rx_seq). An inversion is a pair of copies in one list where the
// copy of the later frame left first. Each is printed (the first ten) with the kinds of both
// frames, and counted per phase; inversions between frames of one source and destination
// address (one flow) are counted apart. Phase 2 must have decided frames of D both ways and
// frames of M both ways (else the writes did not land while the frames flowed); every
// announced write seen on the request bus. Every counter against the model (strict, the
// replicator's tables included), no cell leaked.
// Plusargs: +frames=N per phase (default 120).
class ita_test_flood_order extends ita_test_base;
  localparam bit [47:0] MAC_D = 48'h02_d1_00_00_00_01;
  localparam bit [47:0] MAC_M = 48'h02_d2_00_00_00_01;
  localparam bit [47:0] MAC_FLOOD_BASE = 48'h02_99_00_00_00_00;
  localparam bit [47:0] MAC_BG = 48'h02_d3_00_00_00_01;
  localparam int unsigned MIR_PORT = 2;
  localparam int unsigned BG_PORT = 2;
  localparam int unsigned BG_GROUP = 6;
  localparam int unsigned BG_BASE = 16;
  localparam int unsigned BG_ENTRIES = 16;
  localparam int unsigned BG_IDLE_MAX = 8;
  localparam int unsigned SHOW_MAX = 10;
  int unsigned frames;
  ita_bridge_setup bs;
  int unsigned flood_n;  // unknown addresses used so far
  int unsigned shown;
  // First frame id of each phase (1, 2a, 2b, 3) and the id after the last
  int unsigned ph_lo[4];
  int unsigned ph_hi[4];
  ita_pkg::table_id_e d_tbl;
  int unsigned d_idx;
  ita_pkg::table_id_e m_tbl;
  int unsigned m_idx;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("flood_order", cfg);
    if (!$value$plusargs("frames=%d", frames)) frames = 120;
    flood_n = 0;
    shown   = 0;
  endfunction

  // A frame from port src to destination address da, of len bytes (0: 64 to 192).
  local function ita_frame frame_to(bit [47:0] da, string what, int unsigned len = 0,
                                    int unsigned src = 0);
    ita_frame f;
    f = ita_seq_fixed::udp_frame(env.new_id(), src, 1, (len != 0) ? len : 64 + $urandom_range(128));
    for (int unsigned b = 0; b < 6; b++) f.data[b] = da >> (8 * (5 - b));
    f.stack_name = what;
    return f;
  endfunction

  local function bit [47:0] next_unknown();
    flood_n++;
    return MAC_FLOOD_BASE | 48'(flood_n);
  endfunction

  // The flood group of the untagged VLAN: ports 2 .. NPORTS - 1 twice, then port 1.
  local task flood_group();
    ita_mdl_tables::vlan_t v;
    ita_mdl_tables::group_t g;
    int unsigned a;
    void'(env.mdl.tbl.get_vlan(ita_bridge_setup::VID_UNTAGGED, v));
    a = 0;
    for (int unsigned n = 0; n < 2 * (env.cfg.nports - 2) + 1; n++) begin
      ita_mdl_tables::rep_t e;
      int unsigned p;
      p = (n == 2 * (env.cfg.nports - 2)) ? 1 : 2 + n % (env.cfg.nports - 2);
      e = '{port: p, untagged: 1'b1, vid: ita_bridge_setup::VID_UNTAGGED, routed: 0, nhop: 0};
      env.mdl.tbl.rep[a] = e;
      env.regs.set_rep(a, e);
      a++;
    end
    g.base = 0;
    g.len = a;
    g.excl_src = 1'b1;
    env.mdl.tbl.group[v.flood_group] = g;
    env.regs.set_group(v.flood_group, g);
    $display("%s: flood group %0d of VLAN %0d: %0d replication-list entries", name, v.flood_group,
             ita_bridge_setup::VID_UNTAGGED, a);
  endtask

  // The background group: BG_ENTRIES list entries all for BG_PORT, the ingress port excluded,
  // so a frame of BG_PORT to it takes one replicator cycle per entry and leaves no copy
  // (DROP_EMPTY_GROUP, the replicator chapter), loading the replicator without loading any
  // egress port.
  local task bg_group();
    ita_mdl_tables::group_t g;
    for (int unsigned i = 0; i < BG_ENTRIES; i++) begin
      ita_mdl_tables::rep_t e;
      e = '{
          port: BG_PORT,
          untagged: 1'b1,
          vid: ita_bridge_setup::VID_UNTAGGED,
          routed: 0,
          nhop: 0
      };
      env.mdl.tbl.rep[BG_BASE+i] = e;
      env.regs.set_rep(BG_BASE + i, e);
    end
    g.base = BG_BASE;
    g.len = BG_ENTRIES;
    g.excl_src = 1'b1;
    env.mdl.tbl.group[BG_GROUP] = g;
    env.regs.set_group(BG_GROUP, g);
    bs.entry(env, ita_bridge_setup::VID_UNTAGGED, MAC_BG, ita_pkg::EMD_GROUP, BG_GROUP);
  endtask

  // Background frames of 64 bytes from BG_PORT to the background group.
  local function void background(int unsigned n);
    for (int unsigned i = 0; i < n; i++)
    void'(env.send(frame_to(MAC_BG, "background", 64, BG_PORT)));
  endfunction

  local function ita_pkg::em_entry_t station(bit [47:0] m, bit mirror);
    ita_pkg::em_entry_t e;
    e = '0;
    e.valid = 1'b1;
    e.is_static = 1'b1;
    e.mirror = mirror;
    e.key.vid = 12'(ita_bridge_setup::VID_UNTAGGED);
    e.key.mac = m;
    e.dest.kind = ita_pkg::EMD_PORT;
    e.dest.index = 10'd1;
    return e;
  endfunction

  // Writes a MAC entry under traffic, announced to the environment first (its request is then
  // taken from the request bus and frames are decided for the table their lookups saw).
  local task write_station(ita_pkg::table_id_e tbl, int unsigned idx, ita_pkg::em_entry_t e,
                           int unsigned kind);
    env.expect_em_write(tbl, idx, e, kind);
    env.regs.ta_write(tbl, idx, ita_reg_layer::em_data(e));
  endtask

  local task wait_sent(longint unsigned n);
    while (env.drv[0].frames_sent < n) @(posedge env.crif.core_clk);
  endtask

  local task drain(string what);
    bit ok;
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
  endtask

  // Phase 1 (ph 0), and the same traffic with the background load (phase 3, ph 3).
  local task phase1(int unsigned ph, bit bg);
    ph_lo[ph] = env.next_id;
    if (bg) background(frames);
    for (int unsigned i = 0; i < frames; i++) begin
      if (i % 2 == 0) void'(env.send(frame_to(next_unknown(), "flooded")));
      else void'(env.send(frame_to(ita_bridge_setup::host_mac(1, 0), "unicast to S")));
    end
    drain((ph == 0) ? "phase 1" : "phase 3");
    ph_hi[ph] = env.next_id;
  endtask

  local task phase2a();
    longint unsigned base;
    base = env.drv[0].frames_sent;
    ph_lo[1] = env.next_id;
    for (int unsigned i = 0; i < frames; i++) void'(env.send(frame_to(MAC_D, "to D", 64)));
    wait_sent(base + 20);
    write_station(d_tbl, d_idx, station(MAC_D, 1'b0), 0);
    $display("%s: phase 2a: D written after %0d frames of %0d had been sent", name,
             env.drv[0].frames_sent - base, frames);
    drain("phase 2a");
    ph_hi[1] = env.next_id;
  endtask

  local task phase2b();
    longint unsigned base;
    write_station(m_tbl, m_idx, station(MAC_M, 1'b1), 0);
    repeat (200) @(posedge env.crif.core_clk);
    base = env.drv[0].frames_sent;
    ph_lo[2] = env.next_id;
    background(frames);
    for (int unsigned i = 0; i < frames; i++) void'(env.send(frame_to(MAC_M, "to M", 64)));
    // The flag cleared after a quarter of the frames, set again after half, cleared again
    // after three quarters: two transitions from the replicator's path to the direct one.
    for (int unsigned w = 1; w <= 3; w++) begin
      string act;
      if (w == 2) act = "set";
      else act = "cleared";
      wait_sent(base + w * frames / 4);
      write_station(m_tbl, m_idx, station(MAC_M, w == 2), 1);
      $display("%s: phase 2b: M's mirror flag %s after %0d frames of %0d had been sent", name, act,
               env.drv[0].frames_sent - base, frames);
    end
    drain("phase 2b");
    ph_hi[2] = env.next_id;
  endtask

  local function string kind_of(ita_mdl_expect x);
    if (x.replicated) return (x.desc.action == ita_pkg::ACT_GROUP) ? "flooded" : "mirrored";
    return "unicast";
  endfunction

  local function bit same_flow(ita_mdl_expect a, ita_mdl_expect b);
    for (int unsigned i = 0; i < 12; i++) if (a.frm.data[i] != b.frm.data[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Arrival order per egress port, queue and ingress port over the received copies of the
  // frames with ids lo .. hi - 1 (see the header); returns the inversions, same_n those
  // between frames of one flow.
  local function int unsigned check_order(string phase, int unsigned lo, int unsigned hi,
                                          output int unsigned same_n);
    ita_mdl_copy lists[int unsigned][$];
    int unsigned n;
    n = 0;
    same_n = 0;
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      ita_mdl_expect y;
      x = env.sb.all[i];
      if (x.frm.id < lo || x.frm.id >= hi) continue;
      y = (x.chosen == 1) ? x.alt : x;
      foreach (y.copies[j]) begin
        ita_mdl_copy c;
        c = y.copies[j];
        if (c.state != ita_mdl_copy::CS_RECEIVED) continue;
        lists[(c.port*8+c.queue)*16+x.frm.src_port].push_back(c);
      end
    end
    foreach (lists[k]) begin
      foreach (lists[k][b]) begin
        for (int unsigned a = 0; a < b; a++) begin
          ita_mdl_copy ca;
          ita_mdl_copy cb;
          ca = lists[k][a];
          cb = lists[k][b];
          if (ca.parent.frm.id >= cb.parent.frm.id || cb.rx_seq > ca.rx_seq) continue;
          n++;
          if (same_flow(ca.parent, cb.parent)) same_n++;
          if (shown < SHOW_MAX) begin
            shown++;
            $display(
                "%s: %s: port %0d queue %0d from port %0d: frame id %0d (%s) left %s", name, phase,
                cb.port, cb.queue, cb.parent.frm.src_port, cb.parent.frm.id, kind_of(cb.parent),
                $sformatf("before the copy of frame id %0d (%s), %0d frames apart at the port",
                          ca.parent.frm.id, kind_of(ca.parent), ca.rx_seq - cb.rx_seq));
          end
        end
      end
    end
    $display("%s: %s: %0d order inversions (%0d between frames of one flow)", name, phase, n,
             same_n);
    return n;
  endfunction

  // Frames of phase lo .. hi - 1 to destination da received as replicated and as unicast.
  local function void decided_ways(int unsigned lo, int unsigned hi, bit [47:0] da,
                                   output int unsigned rep_n, output int unsigned uc_n);
    rep_n = 0;
    uc_n  = 0;
    foreach (env.sb.all[i]) begin
      ita_mdl_expect x;
      bit [47:0] d;
      x = env.sb.all[i];
      if (x.frm.id < lo || x.frm.id >= hi || x.state != ita_mdl_expect::ST_RECEIVED) continue;
      for (int unsigned b = 0; b < 6; b++) d = {d[39:0], x.frm.data[b]};
      if (d != da) continue;
      if (x.replicated) rep_n++;
      else uc_n++;
    end
  endfunction

  virtual task body();
    string ph_name[4];
    int unsigned total;
    ph_name = '{
        "phase 1",
        "phase 2a (DA written)",
        "phase 2b (mirror flag cleared)",
        "phase 3 (replicator loaded)"
    };
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.write_maps = 1'b0;
    bs.mir_port = MIR_PORT;
    bs.mir_queue = 0;
    bs.apply(env);
    flood_group();
    bg_group();
    begin
      int unsigned bad;
      env.regs.adm_off();
      env.regs.check_adm(bad);
      if (bad != 0) fail($sformatf("admission configuration: %0d entries differ", bad));
    end
    begin
      bit ok_d;
      bit ok_m;
      env.regs.alloc_mac({12'(ita_bridge_setup::VID_UNTAGGED), MAC_D}, d_tbl, d_idx, ok_d);
      env.regs.alloc_mac({12'(ita_bridge_setup::VID_UNTAGGED), MAC_M}, m_tbl, m_idx, ok_m);
      if (!ok_d || !ok_m) fail("no place in the MAC table for D or M");
    end
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode  = ita_mac_driver::GAP_ZERO;
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
    end
    // The background port: 64-byte frames with 0 to BG_IDLE_MAX idle beats between them
    env.drv[BG_PORT].gap_mode = ita_mac_driver::GAP_RANDOM;
    env.drv[BG_PORT].idle_max = BG_IDLE_MAX;
    env.mdl.lossy = 1'b0;
    env.read_mc = 1'b1;
    env.dyn_mac[MAC_D] = 1'b1;
    env.dyn_mac[MAC_M] = 1'b1;
    env.track_em = 1'b1;
    env.core_mon.track_res = 1'b1;
    phase1(0, 1'b0);
    phase2a();
    phase2b();
    phase1(3, 1'b1);
    if (env.em_expect.size() != 0) fail("announced table writes not seen on the request bus");
    check_no_leak();
    env.sb.finish();
    check_counters(1'b1);
    begin
      int unsigned r;
      int unsigned u;
      decided_ways(ph_lo[1], ph_hi[1], MAC_D, r, u);
      $display("%s: phase 2a: %0d frames to D flooded, %0d unicast", name, r, u);
      if (r == 0 || u == 0) fail("phase 2a: D's entry was not written while its frames flowed");
      decided_ways(ph_lo[2], ph_hi[2], MAC_M, r, u);
      $display("%s: phase 2b: %0d frames to M mirrored, %0d not", name, r, u);
      if (r == 0 || u == 0) fail("phase 2b: M's mirror flag was not cleared while frames flowed");
    end
    total = 0;
    for (int unsigned p = 0; p < 4; p++) begin
      int unsigned same_n;
      int unsigned n;
      n = check_order(ph_name[p], ph_lo[p], ph_hi[p], same_n);
      total += n;
      if (n != 0)
        fail($sformatf(
             "%s: %0d order inversions: frames that left before a copy of an earlier %s",
             ph_name[p],
             n,
             "frame of their ingress port and egress queue"
             ));
    end
    measure("flood_order_inversions", total, "pairs");
  endtask
endclass : ita_test_flood_order
