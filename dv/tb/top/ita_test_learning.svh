// ita_test_learning: hardware learning and aging at the top level against the model (the
// exact-match chapter, "Learning", "Aging"; ita_mdl_learn).
//
// Setup: the bridging setup with one static host per port, the flood groups, learning enabled
// on every VLAN and MAC port, hardware learn mode, no rate limit. Stations 02:a0:00:00:<p>:<i>
// (stations_per_port per MAC port) are unknown at first. Every frame of the run is decided at
// the cycle of its lookups (defer_all with the parse-result cycles), in lookup order, so the
// model learns as the switch does; where the learn engine's write may or may not be seen
// (the chapter gives it no fixed cycle) the frame is predicted either way.
// Phases: (1) frames to the stations from other ports: flooded (unknown); (2) each station
// sends one frame from its port (a learn event each), spaced by learn_gap cycles; after a
// wait, frames to the stations: unicast to their ports, and every station's entry read back at
// the place the model computed (the first free way of its hash-0 bucket, then hash 1, then the
// CAM): valid, dynamic, its port; (3) moves: half of the stations send from another port;
// frames to them go there, the entries say so; (4) aging: AGE_EN with AGE_PERIOD
// (sweep of 8 x buckets + CAM entries), half of the stations keep sending every third of a
// sweep, the others send nothing; after two sweeps and the slack aging is switched off again,
// then frames to the idle ones are flooded again, to the active ones unicast; the idle
// entries read back invalid, the active ones valid.
// Checks: the scoreboard; every counter against the model; the entries read back; the
// exact-match event counters (TBL_OBS_EM_CNT): inserts and moves equal the model's, no learn
// failure and no dropped learn event, age-outs equal the idle stations; no cell leaked at
// quiescence.
// Plusargs: +stations=N per port (default 2), +age_period=N (default: Lab-min 16, Edge 1).
class ita_test_learning extends ita_test_base;
  int unsigned stations_per_port;
  int unsigned age_period;
  ita_bridge_setup bs;
  bit [47:0] st_mac[$];
  int unsigned st_port[$];
  int unsigned st_tbl[int unsigned];
  int unsigned st_idx[int unsigned];

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("learning", cfg);
    if (!$value$plusargs("stations=%d", stations_per_port)) stations_per_port = 2;
    if (!$value$plusargs("age_period=%d", age_period)) age_period = (cfg.CORE_W == 512) ? 1 : 16;
  endfunction

  local function ita_frame frame(int unsigned src, bit [47:0] da, bit [47:0] sa);
    ita_frame f;
    f = ita_seq_fixed::udp_frame(env.new_id(), src, 0, 64 + $urandom_range(64));
    for (int i = 0; i < 6; i++) begin
      f.data[i]   = da[8*(5-i)+:8];
      f.data[6+i] = sa[8*(5-i)+:8];
    end
    f.src_port = src;
    return f;
  endfunction

  local task settle(int unsigned cycles);
    bit ok;
    repeat (cycles) @(posedge env.crif.core_clk);
    env.drain(5000, 64'd1_000_000, ok);
    if (!ok) fail("traffic did not drain");
  endtask

  // Frames from a static host of another port to every station (and a broadcast from each
  // station's port).
  local task to_stations(string what);
    foreach (st_mac[i]) begin
      int unsigned src;
      src = (st_port[i] + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
      void'(env.send(frame(src, st_mac[i], ita_bridge_setup::host_mac(src, 0))));
    end
    settle(200);
    $display("%s: %s: frames to %0d stations sent", name, what, st_mac.size());
  endtask

  // Reads every station's entry at the model's place and checks it.
  local task read_entries(string what, bit [63:0] expect_valid);
    foreach (st_mac[i]) begin
      bit [59:0] k;
      bit [127:0] d;
      ita_pkg::table_id_e t;
      k = ita_mdl_tables::mac_key(ita_bridge_setup::VID_UNTAGGED, st_mac[i]);
      // The place the model computed when the station was learned (kept: an aged entry's
      // place is free again in the model)
      if (env.mdl.tbl.slot_tbl.exists(k)) begin
        st_tbl[i] = env.mdl.tbl.slot_tbl[k];
        st_idx[i] = env.mdl.tbl.slot_idx[k];
      end else if (expect_valid[i] || !st_tbl.exists(i)) begin
        fail($sformatf("%s: station %0d has no place in the model", what, i));
        continue;
      end
      t = (st_tbl[i] == 0) ? ita_pkg::TBL_EM_BUCKET0 :
          (st_tbl[i] == 1) ? ita_pkg::TBL_EM_BUCKET1 : ita_pkg::TBL_EM_CAM;
      env.regs.ta_read(t, st_idx[i], d);
      if (expect_valid[i]) begin
        if (!d[75] || d[74] || d[71:12] != k || d[11:10] != 2'(ita_pkg::EMD_PORT) ||
            int'(d[9:0]) != st_port[i])
          fail($sformatf(
               "%s: station %0d entry %s %0d reads %h, expected valid dynamic port %0d",
               what,
               i,
               t.name(),
               st_idx[i],
               d[75:0],
               st_port[i]
               ));
      end else if (d[75]) begin
        fail($sformatf(
             "%s: station %0d entry %s %0d reads valid %h, expected aged out",
             what,
             i,
             t.name(),
             st_idx[i],
             d[75:0]
             ));
      end
    end
  endtask

  virtual task body();
    bit [63:0] all_v;
    bit [63:0] active;
    longint unsigned sweep;
    longint unsigned t_end;
    ita_mdl_counters dut;
    reset_all(40, 20);
    init();
    bs = new();
    bs.hosts_per_port = 1;
    bs.randomize_tc = 1'b0;
    bs.floods = 1'b1;
    bs.learn = 1'b1;
    bs.apply(env);
    env.regs.set_em_cfg(1, 1'b0, 1'b0, 0, 0, 0);
    env.mdl.learn.mode = ita_mdl_learn::LM_HW;
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.drv[p].gap_mode  = ita_mac_driver::GAP_RANDOM;
      env.drv[p].idle_max  = 8;
      env.mon[p].ready_pct = 100;
      env.mon[p].pause_en  = 1'b0;
    end
    env.mdl.lossy = 1'b0;
    env.core_mon.track_res = 1'b1;
    env.defer_all = 1'b1;
    env.read_mc = 1'b1;
    for (int unsigned p = 0; p < env.cfg.nports; p++)
      for (int unsigned i = 0; i < stations_per_port; i++) begin
        st_mac.push_back({8'h02, 8'ha0, 16'h0, 8'(p), 8'(i)});
        st_port.push_back(p);
      end
    all_v = '1;
    // (1) unknown: flooded
    to_stations("unknown stations");
    // (2) each station sends once; then they are known
    foreach (st_mac[i]) begin
      void'(env.send(frame(st_port[i], 48'hffff_ffff_ffff, st_mac[i])));
      repeat (100) @(posedge env.crif.core_clk);
    end
    settle(3000);
    to_stations("learned stations");
    read_entries("learned", all_v);
    // (3) moves: every second station sends from the next port
    foreach (st_mac[i]) begin
      if (i % 2 == 1) continue;
      st_port[i] = (st_port[i] + 1) % env.cfg.nports;
      void'(env.send(
          frame(
              st_port[i],
              ita_bridge_setup::host_mac(
                  (st_port[i] + 1) % env.cfg.nports, 0
              ),
              st_mac[i])
      ));
      repeat (100) @(posedge env.crif.core_clk);
    end
    settle(3000);
    to_stations("moved stations");
    read_entries("moved", all_v);
    // (4) aging: stations 0, 2, ... stay active, the others idle
    env.regs.set_em_cfg(1, 1'b1, 1'b0, 0, age_period, 0);
    env.mdl.learn.age_en = 1'b1;
    env.mdl.learn.age_period = age_period;
    sweep = env.mdl.learn.sweep_cycles();
    env.mdl.learn.age_from = env.crif.core_cycle;
    active = '0;
    foreach (st_mac[i]) active[i] = (i % 2 == 0);
    t_end = env.crif.core_cycle + 2 * sweep + ita_mdl_learn::AGE_SLACK + ita_mdl_learn::LEARN_BOUND
        + 2000;
    $display("%s: aging on, sweep %0d cycles, waiting until cycle %0d", name, sweep, t_end);
    while (env.crif.core_cycle < t_end) begin
      foreach (st_mac[i])
      if (active[i])
        void'(env.send(
            frame(
                st_port[i],
                ita_bridge_setup::host_mac(
                    (st_port[i] + 1) % env.cfg.nports, 0
                ),
                st_mac[i])
        ));
      repeat (sweep / 3) @(posedge env.crif.core_clk);
    end
    // Aging off again before the checks: the active stations stop sending here, and would age
    // out too while the idle ones are checked and the counters are read.
    env.regs.set_em_cfg(1, 1'b0, 1'b0, 0, age_period, 0);
    env.mdl.learn.age_en = 1'b0;
    settle(500);
    to_stations("after aging");
    read_entries("after aging", active);
    check_no_leak();
    env.sb.finish();
    check_counters(1'b1);
    dut = dut_cnt;
    begin
      longint unsigned m_ins;
      longint unsigned m_mov;
      m_ins = env.mdl.learn.evt_count.exists(ita_pkg::EMEV_LEARN_INSERT) ?
          env.mdl.learn.evt_count[ita_pkg::EMEV_LEARN_INSERT] : 0;
      m_mov = env.mdl.learn.evt_count.exists(ita_pkg::EMEV_LEARN_MOVE) ?
          env.mdl.learn.evt_count[ita_pkg::EMEV_LEARN_MOVE] : 0;
      for (int unsigned e = 0; e < 6; e++)
      $display(
          "%s: exact-match event %s: switch %0d, model %0d",
          name,
          ita_pkg::em_evt_e'(e),
          dut.em[e].pkts,
          env.mdl.learn.evt_count.exists(
              e
          ) ? env.mdl.learn.evt_count[e] : 0
      );
      if (dut.em[ita_pkg::EMEV_LEARN_INSERT].pkts != m_ins) fail("learn inserts differ");
      if (dut.em[ita_pkg::EMEV_LEARN_MOVE].pkts != m_mov) fail("learn moves differ");
      if (dut.em[ita_pkg::EMEV_LEARN_FAIL].pkts != 0) fail("learn failures counted");
      if (dut.em[ita_pkg::EMEV_LEARN_QFULL].pkts != 0) fail("learn events dropped");
      if (dut.em[ita_pkg::EMEV_AGE_OUT].pkts != st_mac.size() / 2)
        fail($sformatf(
             "%0d age-outs counted, %0d idle stations",
             dut.em[ita_pkg::EMEV_AGE_OUT].pkts,
             st_mac.size() / 2
             ));
    end
    $display("%s: %0d deferred decisions, %0d either-way (%0d decided for the alternative)", name,
             env.sb.deferred_total, env.sb.either_total, env.sb.either_alt);
  endtask
endclass : ita_test_learning
