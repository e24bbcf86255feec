// ita_test_table_writes: exact-match entries installed, moved to another port and removed
// through AXI4-Lite while unicast traffic runs, and the corner case of the requirements "a CPU
// write to the entry being looked up in the same cycle".
//
// Setup: the bridging configuration of the tests (ita_bridge_setup, no mirror port) and NDYN
// dynamic stations (MAC 02:d0:00:00:00:<i>) in the untagged and the tagged VLAN, each key given
// one place in the MAC table (ita_reg_layer::alloc_mac) and written there at the start,
// installed to a random MAC port or not valid. Key 0 (untagged VLAN) is the hot key.
// Traffic while the writer runs: port HOT sends 64-byte frames to the hot key with the 25GbE
// spacing (one lookup about every 13 core cycles); the other MAC ports send the random frames
// of ita_seq_unicast, dyn_pct per cent of the frames to a host going to a dynamic station
// instead, with 0 to 24 idle beats between frames (Lab-min 0 to 64: its core bus carries less
// than four ports at line rate). Random egress tready (70-100%) and short pauses.
// Writer: +writes=N times, after a random wait of up to +write_gap core cycles, one dynamic
// entry (the hot key three times in four) is installed to a random MAC port when not valid, else
// moved to a random other MAC port (the hot port included: those frames are then dropped as
// same port) or removed (valid 0), by an indirect table-access write, and read back at once
// under traffic: the read must return the entry as written (hit bit 0: learning is off).
// Checks: the environment takes each write's request from the table-access request bus (table,
// index and data must be as written) and the cycle of each frame's parse result at the resolver
// from the probes; a frame to or from a dynamic station is decided by the model for the table
// as its lookups saw it (the resolver chapter: lookups two cycles after the parse result; the
// exact-match chapter: a lookup sees every write executed up to two cycles after it, and a
// table-access write executes the cycle after its request). Every frame is checked by the
// scoreboard; at the end every counter against the model. Required: every announced write was
// seen on the request bus, and at least one deferred decision differs from the one made when
// its frame was offered. Reported: deferred decisions, changed decisions, and lookups with a
// write of their destination entry executed within 8 cycles (cg_tbl: offsets 0 to 2 are the
// forwarded writes of the corner case).
// Plusargs: +writes=N (default 40), +write_gap=N (default 300), +dyn_pct=P (default 30).
class ita_test_table_writes extends ita_test_base;
  localparam int unsigned NDYN = 4;
  localparam bit [47:0] DYN_BASE = 48'h02_d0_00_00_00_00;
  localparam int unsigned HOT = 2;
  int unsigned writes;
  int unsigned write_gap;
  int unsigned dyn_pct;
  ita_bridge_setup bs;
  ita_seq_unicast seq;
  // Dynamic keys: entry as last written, place in the table, and whether a place was found
  ita_pkg::em_entry_t dyn_e[$];
  ita_pkg::table_id_e dyn_tbl[$];
  int unsigned dyn_idx[$];
  bit traffic_on;
  int unsigned n_install;
  int unsigned n_move;
  int unsigned n_remove;
  int unsigned n_readback;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("table_writes", cfg);
    if (!$value$plusargs("writes=%d", writes)) writes = 40;
    if (!$value$plusargs("write_gap=%d", write_gap)) write_gap = 300;
    if (!$value$plusargs("dyn_pct=%d", dyn_pct)) dyn_pct = 30;
    n_install  = 0;
    n_move     = 0;
    n_remove   = 0;
    n_readback = 0;
  endfunction

  static function bit [47:0] dyn_mac(int unsigned i);
    return DYN_BASE | 48'(i);
  endfunction

  // Writes dynamic key i's entry e at its place (announced to the environment first) and reads
  // it back.
  local task write_dyn(int unsigned i, ita_pkg::em_entry_t e, int unsigned kind);
    bit [127:0] rd;
    env.expect_em_write(dyn_tbl[i], dyn_idx[i], e, kind);
    env.regs.ta_write(dyn_tbl[i], dyn_idx[i], ita_reg_layer::em_data(e));
    dyn_e[i] = e;
    env.regs.ta_read(dyn_tbl[i], dyn_idx[i], rd);
    n_readback++;
    if (rd != ita_reg_layer::em_data(e))
      fail($sformatf(
           "%s index %0d reads back %032h after the write of %032h",
           dyn_tbl[i].name(),
           dyn_idx[i],
           rd,
           ita_reg_layer::em_data(
               e
           )
           ));
  endtask

  local task setup_dyn();
    for (int unsigned v = 0; v < 2; v++) begin
      for (int unsigned m = 0; m < NDYN; m++) begin
        ita_pkg::em_entry_t e;
        ita_pkg::table_id_e tbl;
        int unsigned idx;
        bit ok;
        e = '0;
        e.key.vid = 12'((v == 0) ? ita_bridge_setup::VID_UNTAGGED : ita_bridge_setup::VID_TAGGED);
        e.key.mac = dyn_mac(m);
        e.is_static = 1'b1;
        e.dest.kind = ita_pkg::EMD_PORT;
        e.dest.index = 10'($urandom_range(env.cfg.nports - 1));
        e.valid = $urandom_range(1);
        env.regs.alloc_mac({e.key.vid, e.key.mac}, tbl, idx, ok);
        if (!ok) begin
          $display("%s: no place for dynamic key VID %0d MAC %012h", name, e.key.vid, e.key.mac);
          continue;
        end
        dyn_tbl.push_back(tbl);
        dyn_idx.push_back(idx);
        dyn_e.push_back('0);
        write_dyn(dyn_e.size() - 1, e, e.valid ? 0 : 2);
      end
    end
    if (dyn_e.size() == 0 || dyn_e[0].key.mac != dyn_mac(0))
      fail("the hot key (untagged VLAN, first dynamic station) found no place");
  endtask

  local task writer();
    for (int unsigned w = 0; w < writes; w++) begin
      int unsigned i;
      ita_pkg::em_entry_t e;
      int unsigned kind;
      repeat ($urandom_range(write_gap)) @(posedge env.crif.core_clk);
      i = ($urandom_range(3) != 0) ? 0 : $urandom_range(dyn_e.size() - 1);
      e = dyn_e[i];
      if (!e.valid) begin
        e.valid = 1'b1;
        e.dest.index = 10'($urandom_range(env.cfg.nports - 1));
        kind = 0;
        n_install++;
      end else if ($urandom_range(99) < 65) begin
        e.dest.index =
            10'((int'(e.dest.index) + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports);
        kind = 1;
        n_move++;
      end else begin
        e.valid = 1'b0;
        kind = 2;
        n_remove++;
      end
      write_dyn(i, e, kind);
    end
  endtask

  // Keeps the drivers busy while traffic_on: the hot port with 64-byte frames to the hot key,
  // the other MAC ports with random frames.
  local task feeder();
    while (traffic_on) begin
      for (int unsigned p = 0; p < env.cfg.nports; p++) begin
        ita_frame f;
        if (env.drv[p].mbx.num() >= 2) continue;
        if (p == HOT) begin
          f = ita_seq_fixed::udp_frame(env.new_id(), HOT, (HOT + 1) % env.cfg.nports, 64);
          for (int unsigned b = 0; b < 6; b++) f.data[b] = dyn_mac(0) >> (8 * (5 - b));
          f.stack_name = "hot key";
        end else begin
          f = seq.gen_frame(p);
        end
        void'(env.send(f));
      end
      @(posedge env.crif.core_clk);
    end
  endtask

  virtual task body();
    bit ok;
    reset_all(40, 20);
    init();
    env.axil.delay_max = 1;
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.write_maps = 1'b0;
    seq = new(env, bs);
    seq.dyn_pct = dyn_pct;
    for (int unsigned m = 0; m < NDYN; m++) begin
      seq.dyn_macs.push_back(dyn_mac(m));
      env.dyn_mac[dyn_mac(m)] = 1'b1;
    end
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      int unsigned ml;
      ml = (p % 2 == 1) ? 1518 : env.cfg.max_frame;
      env.regs.set_port(p, 1'b1, 1'b1, ml);
      env.mdl.tbl.max_len[p] = ml;
      env.drv[p].gap_mode = (p == HOT) ? ita_mac_driver::GAP_25G : ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max = edge_cfg ? 24 : 64;
      env.mon[p].ready_pct = 70 + $urandom_range(30);
      env.mon[p].pause_en = 1'b1;
    end
    bs.apply(env);
    env.mdl.lossy = 1'b1;
    env.track_em = 1'b1;
    env.core_mon.track_res = 1'b1;
    setup_dyn();
    $display("%s: %0d MAC entries installed, %0d did not fit; %0d dynamic keys", name,
             bs.installed, bs.not_installed, dyn_e.size());
    traffic_on = 1'b1;
    fork
      feeder();
    join_none
    writer();
    traffic_on = 1'b0;
    env.drain(20000, 64'd2_000_000, ok);
    if (!ok) fail("traffic did not drain");
    $display("%s: %0d writes (%0d installs, %0d moves, %0d removes), %0d read back", name,
             n_install + n_move + n_remove + dyn_e.size(), n_install, n_move, n_remove, n_readback);
    $display("%s: %0d writes taken from the request bus, %0d announced and not seen", name,
             env.em_writes_seen, env.em_expect.size());
    if (env.em_expect.size() != 0) fail("announced table writes not seen on the request bus");
    env.sb.finish();
    check_counters(1'b0);
    $display("%s: %0d deferred decisions, %0d changed by a write; %0d lookups with a write of",
             name, env.sb.deferred_total, env.sb.deferred_changed, env.tbl_near,
             " their destination entry within 8 cycles");
    if (env.sb.deferred_changed == 0) fail("no frame's decision was changed by a table write");
  endtask
endclass : ita_test_table_writes
