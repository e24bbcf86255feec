// ita_env: the top-level verification environment: one MAC driver and one egress monitor per
// port, the CPU agent, the AXI4-Lite master with its register layer, the core-bus monitor,
// the reference model, the scoreboard and the coverage.
//
// send() predicts a frame with the model, hands the prediction to the scoreboard and queues
// the frame at its port's driver (or the CPU agent). start() runs every agent and forwards
// the monitors' frames to the scoreboard and the coverage.
//
// MAC entries written under traffic (track_em): the test names the MAC addresses whose entries
// it writes (dyn_mac) and announces each write (expect_em_write) before it starts it. The
// table-access request of each announced write is taken from the request bus (probe): its
// table, index and data must be the announced ones, and the model logs the entry as executed
// the cycle after the request (the exact-match chapter). A frame with such an address as its
// destination or source, and no error mark that decides its fate first, is predicted when
// offered but decided later: once the cycle of its
// parse result at the resolver (R) is known, the model predicts it again for the table as its
// lookups see it: lookups at R + 2 (the resolver's stage 2) see every write executed at
// R + 4 or earlier (the exact-match chapter's ordering rule).
class ita_env;
  // Lookups are presented two cycles after the parse result and see writes executed up to two
  // cycles after they are presented.
  localparam int unsigned LKP_AFTER_RES = 2;
  localparam int unsigned WR_SEEN_AFTER_LKP = 2;
  // A deferred frame is decided this many cycles after its parse result, when every write it
  // can see has been taken from the request bus.
  localparam int unsigned DECIDE_DELAY = 8;
  typedef struct {
    ita_pkg::table_id_e tbl;
    int unsigned        idx;
    ita_pkg::em_entry_t e;
    int unsigned        kind;  // 0 install, 1 move, 2 remove (coverage)
  } em_write_t;
  ita_mdl_cfg cfg;
  ita_mdl_switch mdl;
  ita_mac_driver drv[];
  ita_mac_monitor mon[];
  ita_cpu_agent cpu;
  ita_axil_master axil;
  ita_reg_layer regs;
  ita_lpm_programmer lpm;
  ita_core_monitor core_mon;
  ita_scoreboard sb;
  ita_coverage cov;
  virtual ita_clk_rst_if crif;
  int unsigned next_id;
  longint unsigned last_egress_cycle;
  bit show_pred;  // +verbose: print every prediction
  int unsigned errors;
  // Every parsed frame deferred to the cycle of its lookups (learning, aging, route changes)
  bit defer_all;
  // The counter reads of the run include the replicator's and the exact-match engine's tables
  bit read_mc;
  // Route changes under traffic (track_lpm): a root write of the prefix-match engine on the
  // table-access request bus in cycle t commits the pending changes of the model's route
  // set; the chapter's ordering (a root write executed the cycle after its request is seen by
  // lookups whose key is in a later cycle; the key is presented with the parse result at the
  // resolver, R, whose view is R + 4) gives the first view that sees it as t + 6; the model
  // takes t + 5 to t + 7 as the window (frames there are predicted either way).
  bit track_lpm;
  longint unsigned lpm_commits;
  // MAC entries written under traffic
  bit track_em;
  bit dyn_mac[bit [47:0]];
  em_write_t em_expect[$];
  longint unsigned em_writes_seen;
  int unsigned em_kind_of[bit [59:0]][longint unsigned];  // kind by key and cycle
  longint unsigned tbl_near;  // deferred frames with a write to their destination near

  function new(ita_cfg_pkg::cfg_t c);
    mdl  = new(c);
    cfg  = mdl.cfg;
    crif = ita_tb_vifs::crif;
    drv  = new[cfg.nports];
    mon  = new[cfg.nports];
    for (int unsigned p = 0; p < cfg.nports; p++) begin
      drv[p] = new(p, ita_tb_vifs::rx[p], crif);
      mon[p] = new(p, ita_tb_vifs::tx[p], crif);
    end
    cpu               = new(cfg.cpu_port, ita_tb_vifs::inj, ita_tb_vifs::trap, crif);
    axil              = new(ita_tb_vifs::axil);
    regs              = new(axil, cfg);
    regs.mtbl         = mdl.tbl;
    lpm               = new(regs, mdl.tbl, cfg.core_bytes == 64);
    core_mon          = new(ita_tb_vifs::probe, crif, cfg.core_bytes);
    sb                = new(mdl);
    sb.cmon           = core_mon;
    cov               = new();
    sb.cov            = cov;
    next_id           = 1;
    last_egress_cycle = 0;
    show_pred         = $test$plusargs("verbose");
    core_mon.cov      = cov;
    errors            = 0;
    track_em          = 1'b0;
    defer_all         = 1'b0;
    read_mc           = 1'b0;
    track_lpm         = 1'b0;
    lpm_commits       = 0;
    em_writes_seen    = 0;
    tbl_near          = 0;
  endfunction

  function void error(string msg);
    errors++;
    $error("env: %s", msg);
  endfunction

  task start();
    axil.reset_signals();
    for (int unsigned p = 0; p < cfg.nports; p++) begin
      automatic int unsigned pp = p;
      fork
        drv[pp].run();
        mon[pp].run();
        forward(mon[pp].out);
      join_none
    end
    fork
      cpu.run();
      forward(cpu.out);
      core_mon.run();
      sb.watch_deq(ita_tb_vifs::probe);
      stack_cov();
      watch_em_writes();
      watch_lpm_commits();
      decide_loop();
    join_none
  endtask

  // Announces a write of a MAC entry that the test is about to start (see the header).
  function void expect_em_write(ita_pkg::table_id_e tbl, int unsigned idx, ita_pkg::em_entry_t e,
                                int unsigned kind);
    em_expect.push_back('{tbl: tbl, idx: idx, e: e, kind: kind});
  endfunction

  local task watch_em_writes();
    forever begin
      ita_pkg::ta_req_t r;
      em_write_t w;
      @(posedge crif.core_clk);
      if (!track_em || em_expect.size() == 0) continue;
      r = core_mon.vif.ta_req;
      if (!r.vld || !r.wr) continue;
      if (!(r.table_id inside {ita_pkg::TBL_EM_BUCKET0, ita_pkg::TBL_EM_BUCKET1,
                               ita_pkg::TBL_EM_CAM}))
        continue;
      w = em_expect.pop_front();
      if (r.table_id != w.tbl || int'(r.index) != w.idx || r.wdata != 128'(w.e))
        error($sformatf(
              "table-access write %s %0d data %0h on the request bus, the test wrote %s %0d %0h",
              r.table_id.name(),
              r.index,
              r.wdata,
              w.tbl.name(),
              w.idx,
              128'(w.e)
              ));
      mdl.tbl.log_mac(w.e, crif.core_cycle + 1);
      em_kind_of[{w.e.key.vid, w.e.key.mac}][crif.core_cycle+1] = w.kind;
      em_writes_seen++;
    end
  endtask

  local task watch_lpm_commits();
    forever begin
      ita_pkg::ta_req_t r;
      @(posedge crif.core_clk);
      if (!track_lpm) continue;
      r = core_mon.vif.ta_req;
      if (!r.vld || !r.wr || r.table_id != ita_pkg::TBL_LPM_ROOT) continue;
      if (mdl.tbl.commit_pending(crif.core_cycle + 5, crif.core_cycle + 7) != 0) lpm_commits++;
    end
  endtask

  local task decide_loop();
    forever begin
      @(posedge crif.core_clk);
      while (core_mon.res_log.size() > 0 &&
             core_mon.res_log[0].cycle + DECIDE_DELAY <= crif.core_cycle) begin
        ita_core_monitor::res_rec_t r;
        r = core_mon.res_log.pop_front();
        if (sb.by_tag.exists(r.tag) && sb.by_tag[r.tag].state == ita_mdl_expect::ST_UNDECIDED)
          decide(sb.by_tag[r.tag], r.cycle);
      end
    end
  endtask

  // Decides a deferred frame whose parse result reached the resolver in cycle res_cycle.
  local function void decide(ita_mdl_expect x, longint unsigned res_cycle);
    ita_mdl_expect   y;
    longint unsigned lkp;
    lkp = res_cycle + LKP_AFTER_RES;
    x.view_cycle = lkp + WR_SEEN_AFTER_LKP;
    y = mdl.predict_at(x.frm, x.view_cycle);
    sb.decide(x, y);
    if (show_pred) $display("env: decided at cycle %0d: %s", x.view_cycle, x.brief());
    // Coverage: writes of the destination entry executed near the lookup's cycle
    if (y.parsed) begin
      bit [59:0] k;
      k = {12'(mdl.rsv.ingress_vid(y.pr, x.frm.src_port)), y.pr.mac_da};
      if (em_kind_of.exists(k)) begin
        int unsigned kinds[longint unsigned];
        kinds = em_kind_of[k];
        foreach (kinds[c]) begin
          longint d;
          d = longint'(c) - longint'(lkp);
          if (d >= -8 && d <= 8) begin
            tbl_near++;
            cov.sample_tbl(int'(d), kinds[c]);
          end
        end
      end
    end
  endfunction

  local task forward(mailbox#(ita_frame) m);
    forever begin
      ita_frame f;
      m.get(f);
      last_egress_cycle = crif.core_cycle;
      sb.egress(f);
    end
  endtask

  // Header stack x start lane, for frames the scoreboard knows (by tag).
  local task stack_cov();
    forever begin
      ita_frame f;
      core_mon.out.get(f);
      if (sb.by_tag.exists(f.tag()))
        cov.sample_stack(sb.by_tag[f.tag()].frm.stack_code, f.stack_code);
    end
  endtask

  function int unsigned new_id();
    return next_id++;
  endfunction

  // Predicts a frame and queues it for sending; returns the prediction.
  function ita_mdl_expect send(ita_frame f);
    ita_mdl_expect x;
    x = mdl.predict(f);
    // Deferred: a frame whose fate its lookups decide (not one that an error mark at its end
    // drops first; a truncated frame would not carry its tag to the parser input either).
    if (dyn_mac.size() != 0 && x.parsed &&
        !(x.reason inside {ita_pkg::DROP_OVERSIZE, ita_pkg::DROP_MAC_ERROR}) &&
        (dyn_mac.exists(
            x.pr.mac_da
        ) || dyn_mac.exists(
            x.pr.mac_sa
        )))
      x.deferred = 1'b1;
    // Learning, aging or route changes under traffic: every parsed frame is decided at the
    // cycle of its lookups, in lookup order (a truncated frame has lost its tag; the runs
    // with defer_all send none).
    if (defer_all && x.parsed && x.reason != ita_pkg::DROP_OVERSIZE) x.deferred = 1'b1;
    if (show_pred) $display("env: predict %s", x.brief());
    sb.add(x);
    if (f.src_port == cfg.cpu_port) void'(cpu.mbx.try_put(f));
    else void'(drv[f.src_port].mbx.try_put(f));
    return x;
  endfunction

  function bit drivers_idle();
    for (int unsigned p = 0; p < cfg.nports; p++) if (!drv[p].idle()) return 1'b0;
    return !cpu.busy && cpu.mbx.num() == 0;
  endfunction

  // Waits until every driver is idle and then until every predicted frame has left or no
  // frame has left for quiet_cycles core cycles; limit bounds the whole wait.
  task drain(longint unsigned quiet_cycles, longint unsigned limit, output bit ok);
    longint unsigned t0;
    t0 = crif.core_cycle;
    ok = 1'b1;
    while (!drivers_idle()) begin
      @(posedge crif.core_clk);
      if (crif.core_cycle - t0 > limit) begin
        ok = 1'b0;
        return;
      end
    end
    last_egress_cycle = crif.core_cycle;
    while (sb.pending() > 0 && crif.core_cycle - last_egress_cycle < quiet_cycles) begin
      @(posedge crif.core_clk);
      if (crif.core_cycle - t0 > limit) begin
        ok = 1'b0;
        return;
      end
    end
    // Let frames in the egress FIFOs and the trap stream finish.
    repeat (200) @(posedge crif.core_clk);
  endtask

  // Reads every counter of the switch into a counter record indexed as the model's; with
  // read_mc also the replicator's and the exact-match engine's tables (the observability
  // chapter's TBL_OBS_MC_CNT, TBL_OBS_MC_DROP_CNT, TBL_OBS_EM_CNT). snap: the snapshot
  // values (index bit 16) instead of the live ones.
  task read_counters(ita_mdl_counters dut, bit snap = 1'b0);
    longint unsigned pk;
    longint unsigned by;
    dut.clear();
    for (int unsigned p = 0; p <= cfg.nports; p++) begin
      regs.read_cnt(ita_pkg::TBL_OBS_PORT_CNT, regs.port_cnt_index(ita_pkg::PCNT_RX, p), pk, by,
                    snap);
      dut.rx[p] = '{pk, by};
      regs.read_cnt(ita_pkg::TBL_OBS_PORT_CNT, regs.port_cnt_index(ita_pkg::PCNT_TX, p), pk, by,
                    snap);
      dut.tx[p] = '{pk, by};
    end
    for (int unsigned q = 0; q < cfg.total_queues(); q++) begin
      regs.read_cnt(ita_pkg::TBL_OBS_Q_CNT, regs.q_cnt_index(ita_pkg::QCNT_ENQ, q), pk, by, snap);
      dut.enq[q] = '{pk, by};
      regs.read_cnt(ita_pkg::TBL_OBS_Q_CNT, regs.q_cnt_index(ita_pkg::QCNT_DEQ, q), pk, by, snap);
      dut.deq[q] = '{pk, by};
      regs.read_cnt(ita_pkg::TBL_OBS_Q_CNT, regs.q_cnt_index(ita_pkg::QCNT_DROP, q), pk, by, snap);
      dut.qdrop[q] = '{pk, by};
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      regs.read_cnt(ita_pkg::TBL_OBS_DROP_CNT, r, pk, by, snap);
      dut.drop[r] = '{pk, by};
    end
    if (!read_mc) return;
    for (int unsigned q = 0; q < cfg.total_queues(); q++) begin
      regs.read_cnt(ita_pkg::table_id_e'(regs.TBL_OBS_MC_CNT), regs.mc_cnt_index(0, q), pk, by,
                    snap);
      dut.mc_copy[q] = '{pk, by};
      regs.read_cnt(ita_pkg::table_id_e'(regs.TBL_OBS_MC_CNT), regs.mc_cnt_index(1, q), pk, by,
                    snap);
      dut.mc_qdrop[q] = '{pk, by};
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      regs.read_cnt(ita_pkg::table_id_e'(regs.TBL_OBS_MC_DROP_CNT), r, pk, by, snap);
      dut.mc_drop[r] = '{pk, by};
    end
    for (int unsigned e = 0; e < 8; e++) begin
      regs.read_cnt(ita_pkg::table_id_e'(regs.TBL_OBS_EM_CNT), e, pk, by, snap);
      dut.em[e] = '{pk, by};
    end
  endtask

  function int unsigned agent_errors();
    int unsigned n;
    n = cpu.errors + axil.errors + regs.errors + core_mon.errors + errors + lpm.errors;
    foreach (mon[p]) n += mon[p].errors;
    return n;
  endfunction
endclass : ita_env
