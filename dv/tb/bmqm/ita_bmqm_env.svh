// ita_bmqm_env: the BM/QM environment: the parser, resolver, scheduler, dispatcher, editor
// event and table-access models, the scoreboard, and the cycle loop that runs them.
//
// Each cycle, on the falling edge of the clock: sample the units' registered outputs
// (credits, status, admissions, QM events and responses, read responses, table responses),
// then let every model drive its inputs for this cycle (the scheduler sees this cycle's
// enqueue, so it can dequeue in the same cycle), then, a moment later, check the editor's
// events through BM's combinational merge. Tests run on the rising edge and only change the
// models' queues and knobs. Also: reset and init-sweep checks, drain, the leak check through
// table access, the cycle and progress watchdogs, and the summary.
class ita_bmqm_env;
  virtual ita_tb_bmqm_if vif;
  ita_bmqm_core_drv      drv;
  ita_bmqm_res           res;
  ita_bmqm_sched         sched;
  ita_bmqm_disp          disp;
  ita_bmqm_ta            ta;
  ita_bmqm_ped_evt       ped;
  ita_bmqm_sb            sb;
  int unsigned           nbytes;
  int unsigned           nports;  // MAC ports
  int unsigned           nq;
  int unsigned           tq;
  int unsigned           ncells;
  int unsigned           npds;
  longint                max_cycles            = 4_000_000;
  longint                stall_limit           = 60000;  // cycles without progress while work waits
  int unsigned           errors                = 0;
  // Reset and init sweep
  longint                t_release             = 0;
  int unsigned           init_bm_lat           = 0;
  int unsigned           init_qm_lat           = 0;
  int unsigned           n_resets              = 0;
  local bit              bm_done_seen;
  local bit              qm_done_seen;
  local bit              mcr_done_seen;
  int unsigned           init_mcr_lat          = 0;
  local int unsigned     rst_cycles            = 0;
  local bit              busy_prev             = 0;

  function new(virtual ita_tb_bmqm_if vif);
    this.vif = vif;
    nbytes   = core_bytes(CFG);
    nports   = CFG.NPORTS;
    nq       = CFG.NQUEUES;
    tq       = total_queues(CFG);
    ncells   = CFG.NCELLS;
    npds     = CFG.NPDS;
    drv      = new(vif, nbytes);
    res      = new(vif);
    sched    = new(vif, nports, nq);
    disp     = new(vif, nbytes, nports + 1, SPEC_RD_LAT);
    ta       = new(vif);
    ped      = new(vif);
    sb       = new(vif, ncells, npds, nports, nq, SPEC_DEQ_LAT);
    drv.sb   = sb;
    drv.res  = res;
    sched.sb = sb;
    disp.sb  = sb;
    ta.sb    = sb;
    sb.sched = sched;
    sb.disp  = disp;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", vif.cyc, msg);
  endfunction

  // "match" or "MISMATCH" (a function keeps the string unpadded).
  static function string verdict(bit ok);
    if (ok) return "match";
    return "MISMATCH";
  endfunction

  function int unsigned total_errors();
    return errors + sb.errors + disp.errors + ta.errors + res.errors + vif.pr_err;
  endfunction

  function void flush_models();
    drv.flush();
    res.flush();
    sched.flush();
    disp.flush();
    ta.flush();
    ped.flush();
    sb.flush();
  endfunction

  task start();
    fork
      loop();
    join_none
  endtask

  // Outputs that must stay quiet from the second cycle of reset to the end of the sweep.
  local function void check_quiet();
    if (vif.enq.vld || vif.res_credit || vif.deq_rsp.vld || vif.rd_rsp.vld ||
        vif.evt_enq.vld || vif.evt_deq.vld || vif.evt_qdrop.vld || vif.drop_ped_busy ||
        vif.irq_exhausted || vif.irq_no_pd || vif.bm_ta_rsp.vld || vif.qm_ta_rsp.vld ||
        vif.mcr_ta_rsp.vld || vif.mc_copy.vld || vif.mc_res.vld ||
        vif.evt_mc_copy.vld || vif.evt_mc_qdrop.vld || vif.evt_mc_drop.vld || vif.irq_mcr_drop ||
        vif.deq_hold) begin
      error("an output pulse during reset or the init sweep");
    end
  endfunction

  local task loop();
    forever begin
      @(negedge vif.clk);
      if (vif.cyc > max_cycles) begin
        $display("TEST FAILED: cycle watchdog, %0d cycles", vif.cyc);
        $fatal(1, "cycle watchdog");
      end
      if (!vif.rst_n) begin
        rst_cycles++;
        if (rst_cycles > 1) check_quiet();
        flush_models();
        drv.step();
        res.step();
        sched.step(0, 0);
        disp.step();
        ta.step();
        ped.step(0);
        bm_done_seen = 0;
        qm_done_seen = 0;
        mcr_done_seen = 0;
        busy_prev    = 0;
        continue;
      end
      if (rst_cycles > 0) begin
        t_release  = vif.cyc;
        rst_cycles = 0;
      end
      if (!bm_done_seen && vif.bm_init_done) begin
        bm_done_seen = 1;
        init_bm_lat  = vif.cyc - t_release;
      end
      if (!qm_done_seen && vif.qm_init_done) begin
        qm_done_seen = 1;
        init_qm_lat  = vif.cyc - t_release;
      end
      if (!mcr_done_seen && vif.mcr_init_done) begin
        mcr_done_seen = 1;
        init_mcr_lat  = vif.cyc - t_release;
      end
      if (!(vif.bm_init_done && vif.qm_init_done && vif.mcr_init_done)) begin
        // Nothing is offered to the units before both init sweeps are done (the units assert
        // that no descriptor, cell read or enqueue comes earlier).
        check_quiet();
        drv.drive_idle();
        res.drive_idle();
        sched.step(0, 0);
        disp.drive_idle();
        ta.step();
        ped.flush();
        ped.drive_idle();
        continue;
      end
      // Outputs of this cycle
      res.sample();
      sb.sample_status();
      sb.sample_adm();
      sb.sample_qm();
      disp.sample();
      ta.sample();
      // Inputs of this cycle
      drv.step();
      res.step();
      sched.step(vif.enq.vld, sb.qid_of(vif.enq.port, vif.enq.queue));
      sb.end_cycle();
      disp.step();
      ta.step();
      ped.step(busy_prev);
      busy_prev = vif.drop_ped_busy;
      if (!sb.idle() && (vif.cyc - sb.last_progress > stall_limit)) begin
        $display("TEST FAILED: no progress for %0d cycles (%0d frames wait for admission)",
                 stall_limit, sb.adm_q.size());
        for (int q = 0; q < int'(tq); q++) begin
          if (sb.mq[q].size() != 0) begin
            $display("  queue %0d: %0d frames, scheduler count %0d, lock %0d, port in flight %0d",
                     q, sb.mq[q].size(), sched.avail[q], sched.lock[q],
                     sched.inflight[sched.port_of(q)]);
          end
        end
        $display("  dequeues waiting %0d, dispatcher idle %0d, stall %0d, scheduler stop %0d",
                 sb.dq.size(), disp.idle(), disp.stall, sched.stop);
        $fatal(1, "progress watchdog");
      end
      #1;
      sb.sample_comb();
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Reset both units (synchronous, active low) for n cycles, then wait for both init sweeps;
  // the sweep latencies are compared with the specification.
  task reset_dut(int unsigned n);
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    wait_cycles(n);
    vif.rst_n <= 1'b1;
    n_resets++;
    wait_init();
  endtask

  task wait_init();
    longint t0;
    t0 = vif.cyc;
    while (!(vif.bm_init_done && vif.qm_init_done && vif.mcr_init_done && vif.rst_n)) begin
      @(posedge vif.clk);
      if (vif.cyc - t0 > 2 * (ncells + npds + CFG.REP_ENTRIES) + 100) begin
        error("init sweep did not finish");
        return;
      end
    end
    wait_cycles(2);
    check_init_latency();
    adm_open_all();
  endtask

  // After every reset: every queue's admission word read back against the buffer manager
  // chapter's reset state (ALPHA 7, RESERVE 1 cell), then every queue opened to the whole
  // buffer (ALPHA 0: no dynamic threshold, RESERVE 0), the premise of the bench's models;
  // the adm test programs its own settings from there.
  localparam logic [TA_DATA_W-1:0] ADM_RESET_WORD = TA_DATA_W'(7 | (1 << 4));

  task adm_open_all();
    ita_bmqm_ta_item it;
    for (int unsigned q = 0; q < tq; q++) begin
      it = new(TBL_BM_QADM, q);
      ta_access(it);
      if (it.err || (it.rdata != ADM_RESET_WORD))
        error($sformatf(
              "TBL_BM_QADM[%0d] after reset: %0h, reset state %0h", q, it.rdata, ADM_RESET_WORD));
      it = new(TBL_BM_QADM, q, 1, '0);
      ta_access(it);
      if (it.err) error($sformatf("TBL_BM_QADM[%0d] write answered err", q));
    end
  endtask

  function void check_init_latency();
    int unsigned bm_exp;
    int unsigned qm_exp;
    bm_exp = cells_per_bank(CFG) + 1;
    qm_exp = npds + 1;
    $display("LATENCY reset release to BM o_init_done: %0d cycles, specification %0d: %s",
             init_bm_lat, bm_exp, verdict(init_bm_lat == bm_exp));
    $display("LATENCY reset release to QM o_init_done: %0d cycles, specification %0d: %s",
             init_qm_lat, qm_exp, verdict(init_qm_lat == qm_exp));
    if (init_bm_lat != bm_exp) error("BM init sweep latency differs from the specification");
    if (init_qm_lat != qm_exp) error("QM init sweep latency differs from the specification");
    $display("LATENCY reset release to MCR o_init_done: %0d cycles, specification %0d: %s",
             init_mcr_lat, CFG.REP_ENTRIES + 1, verdict(init_mcr_lat == CFG.REP_ENTRIES + 1));
    // Asserted in the runs that ask for it (+check_mcr_init: run smoke), printed in all.
    if ((init_mcr_lat != CFG.REP_ENTRIES + 1) && $test$plusargs("check_mcr_init"))
      error("MCR init sweep latency differs from the specification");
  endfunction

  // One table access; returns when it is answered.
  task ta_access(ita_bmqm_ta_item it);
    ta.q.push_back(it);
    while (!it.done) @(posedge vif.clk);
  endtask

  function bit all_idle();
    return drv.idle() && sb.idle() && disp.idle() && ta.idle() && !ped.held;
  endfunction

  // Wait until every placed frame is admitted, dequeued and read back.
  task drain(longint limit = 2_000_000);
    longint t0;
    t0 = vif.cyc;
    sched.stop    = 0;
    sched.force_q = -1;
    sched.burst_q = -1;
    foreach (sched.lock[q]) sched.lock[q] = 0;
    disp.stall = 0;
    if (sched.deq_pct == 0) sched.deq_pct = 50;
    while (!all_idle()) begin
      @(posedge vif.clk);
      if (vif.cyc - t0 > limit) begin
        error($sformatf(
              "drain did not finish: driver %0d, admission %0d, dispatcher %0d",
              drv.idle(),
              sb.adm_q.size(),
              disp.idle()
              ));
        return;
      end
    end
    wait_cycles(40);
  endtask

  // Every cell and descriptor back, nothing pending, credits home: read through table
  // access and on the ports.
  task leak_check(string where);
    ita_bmqm_ta_item           it;
    ita_bm_pkg::bm_ta_status_t s;
    ita_qm_pkg::qm_ta_queue_t  qe;
    int unsigned               bad_q;
    // The walker returns the cells of the last dropped frames after they left the model: wait
    // until nothing waits for it (one cell per cycle on an idle unit).
    for (int i = 0; i < 400; i++) begin
      it = new(TBL_BM_STATUS, 0);
      ta_access(it);
      s = ita_bm_pkg::bm_ta_status_t'(it.rdata);
      if (s.walk_pending == 0) break;
      wait_cycles(100);
    end
    $display(
        "LEAK CHECK %s: BM free %0d + %0d of %0d cells, frames %0d, descriptors %0d, walk %0d;",
        where, s.free_bank0, s.free_bank1, ncells, s.frames_pending, s.desc_pending,
        s.walk_pending);
    if (it.err || (s.free_bank0 != ncells / 2) || (s.free_bank1 != ncells / 2) ||
        (s.frames_pending != 0) || (s.desc_pending != 0) || (s.walk_pending != 0) ||
        !s.init_done) begin
      error($sformatf("%s: TBL_BM_STATUS shows cells or frames not returned", where));
    end
    $display("LEAK CHECK %s: QM free descriptors %0d of %0d, resolver credits %0d of %0d", where,
             vif.pd_free, npds, res.credits, DESC_CREDITS);
    if (int'(vif.pd_free) != int'(npds)) error($sformatf("%s: QM descriptors not returned", where));
    if (res.credits != DESC_CREDITS) error($sformatf("%s: descriptor credits not returned", where));
    bad_q = 0;
    for (int q = 0; q < int'(tq); q++) begin
      it = new(TBL_QM_QUEUE, q);
      ta_access(it);
      qe = ita_qm_pkg::qm_ta_queue_t'(it.rdata);
      if (it.err || (qe.pkts != 0) || (qe.cells != 0) || (vif.q_pkts[q] != 0)) bad_q++;
    end
    if (bad_q != 0) error($sformatf("%s: %0d queues not empty in TBL_QM_QUEUE", where, bad_q));
    if (sb.live.size() != 0) error($sformatf("%s: %0d cells never freed", where, sb.live.size()));
    // Reference state (TBL_BM_ADM: free cells 15:0, live multicast frames 63:48, release
    // queue 79:64, finals waiting 95:80) and the replicator (TBL_MCR_STATUS: frames in the
    // frame FIFO 7:0, a frame in the pipeline 8, init done 9), by the chapters' layouts.
    it = new(TBL_BM_ADM, 0);
    ta_access(it);
    $display("LEAK CHECK %s: TBL_BM_ADM free %0d, live multicast %0d, release queue %0d, %s%0d",
             where, it.rdata[15:0], it.rdata[63:48], it.rdata[79:64], "finals ", it.rdata[95:80]);
    if (it.err || (int'(it.rdata[15:0]) != int'(ncells)) || (it.rdata[63:48] != 0) ||
        (it.rdata[79:64] != 0) || (it.rdata[95:80] != 0)) begin
      error($sformatf("%s: TBL_BM_ADM shows references or cells not returned", where));
    end
    it = new(TBL_MCR_STATUS, 0);
    ta_access(it);
    $display("LEAK CHECK %s: TBL_MCR_STATUS frames waiting %0d, busy %0d, init %0d, %s %0d %0d",
             where, it.rdata[7:0], it.rdata[8], it.rdata[9], "frames/requests", it.rdata[47:16],
             it.rdata[79:48]);
    if (it.err || (it.rdata[8:0] != 0) || !it.rdata[9]) begin
      error($sformatf("%s: TBL_MCR_STATUS shows frames in the replicator", where));
    end
    if (int'(vif.buf_used) != 0) error($sformatf("%s: o_buf_used = %0d", where, vif.buf_used));
    if (sb.mc_live.size() != 0 || sb.exp_copies.size() != 0) begin
      error($sformatf(
            "%s: model: %0d multicast frames not released, %0d copies not seen",
            where,
            sb.mc_live.size(),
            sb.exp_copies.size()
            ));
    end
  endtask

  // One measured fixed latency against the specification: the measured minimum and maximum
  // must both be the specification's figure. A latency the run must measure (req) and has
  // no sample of is an error; one it need not measure and did not is reported as such.
  function void lat_line(string what, int unsigned n, int unsigned lo, int unsigned hi,
                         int unsigned spec, bit req);
    if (n == 0) begin
      if (req) begin
        $display("LATENCY %s: no sample, this run must measure it, specification %0d: MISMATCH",
                 what, spec);
        error($sformatf("latency %s not measured", what));
      end else begin
        $display("LATENCY %s: not measured in this run (not one of its measurements)", what);
      end
      return;
    end
    $display("LATENCY %s: min %0d max %0d over %0d, specification %0d: %s", what, lo, hi, n, spec,
             verdict(lo == spec && hi == spec));
    if (lo != spec || hi != spec)
      error($sformatf("latency %s differs from the specification", what));
  endfunction

  // Summary; req_byp and req_d2e: the run must measure the bypass and the descriptor-to-
  // enqueue latency (the cell read and the dequeue latency: every run).
  function void report(bit req_byp, bit req_d2e);
    $display("SUMMARY frames placed %0d, enqueued %0d, dequeued %0d, read back %0d", sb.n_placed,
             sb.n_enq, sb.n_deq, sb.n_read);
    for (int r = 0; r < 64; r++) begin
      if (sb.n_drop[r] != 0) begin
        $display("SUMMARY drops %s: %0d", drop_reason_e'(r), sb.n_drop[r]);
      end
    end
    $display("SUMMARY queue drops %0d, editor events passed %0d (held %0d cycles)", sb.n_qdrop,
             sb.n_ped_pass, ped.n_held);
    $display("SUMMARY core bus: %0d words, %0d shared, %0d flush frames, %0d stall cycles",
             drv.n_words, drv.n_shared, drv.n_flush, drv.n_stall);
    $display("SUMMARY start lanes: %0d %0d %0d %0d %0d %0d %0d %0d", drv.n_lane[0], drv.n_lane[1],
             drv.n_lane[2], drv.n_lane[3], drv.n_lane[4], drv.n_lane[5], drv.n_lane[6],
             drv.n_lane[7]);
    $write("SUMMARY dequeues %0d, back-to-back %0d, same-cycle enqueue and dequeue ", sched.n_deq,
           sched.n_b2b);
    $display("by packets held before: 0:%0d 1:%0d 2:%0d 3+:%0d", sched.same_case[0],
             sched.same_case[1], sched.same_case[2], sched.same_case[3]);
    $write("SUMMARY cell reads %0d, descriptor credit waits %0d, ", disp.n_reads,
           res.n_credit_wait);
    $display("table accesses %0d (status polls %0d)", ta.n_done, ta.n_polls);
    $write("SUMMARY bank probe: %0d cell writes, %0d beside a read, %0d held, ", vif.pr_writes,
           vif.pr_wr_beside_rd, vif.pr_held);
    $write("%0d held writes won a read's bank, %0d reads queued, ", vif.pr_held_win, vif.pr_queued);
    $display("%0d count-rule checks, %0d short last cells, %0d table accesses that took a bank",
             vif.pr_pref, vif.pr_short, vif.pr_ta_claims);
    $display("SUMMARY repeated reads of one cell (bank hammer): %0d", disp.n_hammer);
    $display("SUMMARY read holds %0d (least gap %0d cycles), %0d cycles after one held a read back",
             disp.n_hold, disp.hold_gap_min, disp.n_hold_skip);
    $display("SUMMARY bank probe violations: %0d", vif.pr_err);
    lat_line("cell read request to response", disp.n_reads, disp.lat_min, disp.lat_max, SPEC_RD_LAT,
             1);
    lat_line("dequeue request to response", sb.n_deq, sb.deq_min, sb.deq_max, SPEC_DEQ_LAT, 1);
    lat_line("enqueue to dequeue response through the bypass (0 + dequeue latency)", sb.byp_n,
             sb.byp_min, sb.byp_max, SPEC_DEQ_LAT, req_byp);
    lat_line("descriptor to enqueue, frame written 64 or more cycles before", sb.d2e_n, sb.d2e_min,
             sb.d2e_max, SPEC_D2E_LAT, req_d2e);
    lat_line("join to unicast enqueue-stage outcome", sb.j2e_n, sb.j2e_min, sb.j2e_max,
             SPEC_J2E_LAT, 0);
    lat_line("last word to enqueue, descriptor before, no read", sb.l2e_n, sb.l2e_min, sb.l2e_max,
             SPEC_L2E_LAT, 0);
    lat_line("last word to enqueue with a flush cycle, descriptor before, no read", sb.l2e_f_n,
             sb.l2e_f_min, sb.l2e_f_max, SPEC_L2E_FLUSH_LAT, 0);
    $write("SUMMARY multicast: %0d frames to the replicator (%0d groups), %0d joined dropped, ",
           sb.n_mc_frames, sb.n_mc_group, sb.n_mc_join_drop);
    $display("expected copies list %0d unicast %0d mirror %0d cpu %0d, all-excluded %0d",
             sb.n_exp_list, sb.n_exp_uni, sb.n_exp_mir, sb.n_exp_cpu, sb.n_exp_empty);
    $write(
        "SUMMARY multicast: excluded ingress port %0d, ingress port kept %0d, port out of range ",
        sb.n_excl_src, sb.n_src_kept);
    $display("%0d; copies enqueued %0d, dropped %0d, read %0d, dereferences %0d, results %0d",
             sb.n_excl_port, sb.n_copy_enq, sb.n_mc_qdrop, sb.n_copy_read, disp.n_deref,
             sb.n_mc_res);
    for (int r = 0; r < 64; r++) begin
      if (sb.n_mc_drop[r] != 0)
        $display("SUMMARY mc_drop %s: %0d", drop_reason_e'(r), sb.n_mc_drop[r]);
    end
    $display("SUMMARY dequeue holds honoured %0d", sched.n_deq_hold);
  endfunction
endclass : ita_bmqm_env
