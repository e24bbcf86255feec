// ita_bmqm_test_base: base of the BM/QM tests: frame helpers, the table-access checks that
// run beside the traffic (each counted also when frames were in flight at its request),
// coverage requirements and the common end of a run (drain, leak check, summary with the
// latencies the test must measure, verdict).
virtual class ita_bmqm_test_base;
  typedef drop_reason_e reason_q_t[$];

  ita_bmqm_env env;
  string name;
  int unsigned n_frames;
  int unsigned next_id = 0;
  int unsigned errors = 0;
  // Frame mix
  int unsigned err_pct = 0;  // frames with an error mark
  int unsigned drop_pct = 10;  // frames with an ACT_DROP descriptor
  int unsigned hot_pct = 40;  // frames to one of a few hot queues
  int unsigned long_pct = 15;  // frames above 1,518 bytes
  int hot[$];
  int unsigned max_queued = 6;  // frames handed to the driver ahead
  // Descriptor delay after placement: 0 cycles, 1 to dly_short_max, or (dly_long_pct)
  // dly_short_max + 1 to dly_long_max
  int unsigned dly_zero_pct = 20;
  int unsigned dly_long_pct = 15;
  int unsigned dly_short_max = 40;
  int unsigned dly_long_max = 300;
  // Latencies of the summary that this test must measure (cell read and dequeue: every test)
  bit lat_byp = 0;  // enqueue to dequeue response through the bypass
  bit lat_d2e = 0;  // descriptor to enqueue
  // Multicast kinds (plusarg +mc_pct): frames made ACT_GROUP, or ACT_FORWARD with mirror
  // and/or copy to the CPU port, over replication lists the test writes through
  // TBL_MCR_LIST before its traffic (chapter "Multicast replicator", Tables).
  int unsigned mc_pct = 0;
  bit lists = 0;  // write the lists even without multicast frames
  int unsigned rep_region[$];  // entries written
  int unsigned self_base;  // three entries, every one the port self_port
  int unsigned self_port;
  int unsigned oor_base;  // two entries with ports that do not exist
  int unsigned n_mk_group = 0;
  int unsigned n_mk_self = 0;
  int unsigned n_mk_oor = 0;
  int unsigned n_mk_fwd = 0;
  // Table access beside the traffic
  bit ta_run = 0;
  int unsigned n_ta_queue = 0;
  int unsigned n_ta_pd = 0;
  int unsigned n_ta_cell = 0;
  int unsigned n_ta_link = 0;
  int unsigned n_ta_err = 0;
  // The same reads, counted only when frames were in flight at the request
  int unsigned n_ta_queue_tr = 0;
  int unsigned n_ta_pd_tr = 0;
  int unsigned n_ta_cell_tr = 0;
  int unsigned n_ta_link_tr = 0;

  function new(string name, ita_bmqm_env env, int unsigned n_frames);
    this.name     = name;
    this.env      = env;
    this.n_frames = n_frames;
    for (int i = 0; i < 3; i++) hot.push_back($urandom_range(0, env.tq - 1));
    void'($value$plusargs("mc_pct=%d", mc_pct));
  endfunction

  // A replication-list entry by the chapter's layout: bits 3:0 port, 4 untagged, 16:5 VID,
  // 17 routed, 29:18 next hop.
  static function int unsigned mk_entry(int unsigned port, bit untagged, int unsigned vid,
                                        bit routed, int unsigned nhop);
    return (port & 'hf) | (int'(untagged) << 4) | ((vid & 'hfff) << 5) | (int'(routed) << 17) |
        ((nhop & 'hfff) << 18);
  endfunction

  function int unsigned rand_entry();
    int unsigned port;
    if ($urandom_range(0, 99) < 4) port = $urandom_range(CFG.NPORTS + 1, 15);
    else port = $urandom_range(0, CFG.NPORTS);
    return mk_entry(port, $urandom_range(0, 1), $urandom, $urandom_range(0, 1), $urandom);
  endfunction

  task write_entry(int unsigned a, int unsigned ent);
    ita_bmqm_ta_item it;
    it = new(TBL_MCR_LIST, a, 1, TA_DATA_W'(ent));
    env.ta_access(it);
    if (it.err) error($sformatf("TBL_MCR_LIST write of entry %0d answered err", a));
    env.sb.rep[a] = ent;
  endtask

  // Random lists over the whole list RAM (Lab-min) or its first 192 and last 64 entries
  // (Edge-switch: groups that wrap at the end of the RAM), a group of three entries of one
  // port (with excl_src, from that port: every candidate excluded) and one of two ports that
  // do not exist; then a few entries read back.
  task program_lists();
    ita_bmqm_ta_item it;
    int unsigned     n;
    int unsigned     a;
    n = CFG.REP_ENTRIES;
    rep_region.delete();
    for (int unsigned i = 0; i < n; i++) begin
      if (n <= 256 || i < 192 || i >= n - 64) rep_region.push_back(i);
    end
    foreach (rep_region[i]) write_entry(rep_region[i], rand_entry());
    self_port = $urandom_range(0, CFG.NPORTS - 1);
    self_base = (n <= 256) ? n - 6 : 100;
    for (int i = 0; i < 3; i++) begin
      write_entry(self_base + i, mk_entry(self_port, $urandom_range(0, 1), $urandom, 0, 0));
    end
    oor_base = self_base + 3;
    for (int i = 0; i < 2; i++) begin
      write_entry(oor_base + i, mk_entry($urandom_range(CFG.NPORTS + 1, 15), 0, $urandom, 0, 0));
    end
    for (int i = 0; i < 8; i++) begin
      a  = rep_region[$urandom_range(0, rep_region.size()-1)];
      it = new(TBL_MCR_LIST, a);
      env.ta_access(it);
      if (it.err || (it.rdata != TA_DATA_W'(env.sb.rep[a]))) begin
        error($sformatf(
              "TBL_MCR_LIST[%0d] read %0h err %0d, written %0h", a, it.rdata, it.err, env.sb.rep[a]
              ));
      end
    end
    // An index out of range and a write to TBL_MCR_STATUS answer err.
    it = new(TBL_MCR_LIST, n);
    env.ta_access(it);
    if (!it.err) error("TBL_MCR_LIST index out of range answered without err");
    it = new(TBL_MCR_STATUS, 0, 1, '1);
    env.ta_access(it);
    if (!it.err) error("TBL_MCR_STATUS write answered without err");
    $display("LISTS %0d replication-list entries written, self group %0d (port %0d), %s %0d",
             rep_region.size(), self_base, self_port, "group of missing ports", oor_base);
  endtask

  // Make f a multicast kind: a group (random, the self group from its port, or the group of
  // missing ports), with mirror and copy to the CPU port now and then, or a forwarded frame
  // with mirror and/or copy to the CPU port.
  function void make_mc(ita_bmqm_frame f);
    int unsigned r;
    int unsigned lmax;
    f.desc.mirror    = ($urandom_range(0, 99) < 15);
    f.desc.copy_cpu  = ($urandom_range(0, 99) < 15);
    f.desc.mir_port  = port_t'($urandom_range(0, CFG.NPORTS));
    f.desc.mir_queue = queue_t'($urandom_range(0, env.nq - 1));
    r = $urandom_range(0, 99);
    if (r < 70) begin
      f.desc.action   = ACT_GROUP;
      f.desc.excl_src = $urandom_range(0, 1);
      lmax            = (CFG.REP_ENTRIES < 12) ? CFG.REP_ENTRIES : 12;
      if (r < 8) begin
        f.set_src(self_port);
        f.desc.rep_base = rep_idx_t'(self_base);
        f.desc.rep_len  = 3;
        n_mk_self++;
      end else if (r < 12) begin
        f.desc.rep_base = rep_idx_t'(oor_base);
        f.desc.rep_len  = 2;
        n_mk_oor++;
      end else begin
        f.desc.rep_base = rep_idx_t'(rep_region[$urandom_range(0, rep_region.size()-1)]);
        f.desc.rep_len  = $urandom_range(1, lmax);
      end
      n_mk_group++;
    end else begin
      f.desc.action = ACT_FORWARD;
      if (!f.desc.mirror && !f.desc.copy_cpu) begin
        if ($urandom_range(0, 1)) f.desc.mirror = 1;
        else f.desc.copy_cpu = 1;
      end
      n_mk_fwd++;
    end
    // A priority-tagged frame (outer tag with VID 0) now and then.
    f.desc.prio_tag = f.desc.present[HDR_VLAN0] && ($urandom_range(0, 3) == 0);
    // The resolver sets TRAP_COPY for a copy to the CPU port of a forwarded frame.
    if (f.desc.copy_cpu && $urandom_range(0, 1)) f.desc.trap_reason = TRAP_COPY;
  endfunction

  pure virtual task body();

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s: %s", env.vif.cyc, name, msg);
  endfunction

  // A coverage goal of the test that the run must reach.
  function void require(bit cond, string what);
    if (!cond) error({"not reached: ", what});
    else $display("COVERED %s", what);
  endfunction

  function int unsigned max_len();
    return CFG.MAX_FRAME_B;
  endfunction

  function int unsigned rand_len();
    int unsigned r;
    int unsigned k;
    r = $urandom_range(0, 99);
    if (r < 35) return $urandom_range(60, 128);
    if (r < 55) begin
      // around a multiple of the cell size
      k = $urandom_range(1, (max_len() / CELL_B < 24) ? max_len() / CELL_B : 24);
      return $urandom_range(
          (k * CELL_B - 1 < 60) ? 60 : k * CELL_B - 1,
          (k * CELL_B + 1 > max_len()) ? max_len() : k * CELL_B + 1
      );
    end
    if (r < 100 - long_pct) return $urandom_range(129, 1518);
    return $urandom_range(1519, max_len());
  endfunction

  function void set_forward(ita_bmqm_frame f, int q);
    f.desc.action    = ACT_FORWARD;
    f.desc.dst_port  = port_t'(q >> $clog2(env.nq));
    f.desc.dst_queue = queue_t'(q & (env.nq - 1));
  endfunction

  // The drop reasons a descriptor from the resolver carries: those of the resolver chapter's
  // precedence (malformed, inject header, unknown VLAN, VLAN filter, source discard, routing,
  // discard entry, same port, empty group) and the prefix engine's and routing drops
  // (DROP_NO_ROUTE, DROP_NEXT_HOP, DROP_TTL_EXPIRED, DROP_IP_EXCEPTION). The buffer manager
  // passes any of them on.
  function reason_q_t rsv_reasons();
    return
    '{
        DROP_MALFORMED,
        DROP_INJECT_HEADER,
        DROP_UNKNOWN_VLAN,
        DROP_VLAN_FILTER,
        DROP_SRC_DISCARD,
        DROP_NO_ROUTE,
        DROP_DISCARD_ENTRY,
        DROP_SAME_PORT,
        DROP_EMPTY_GROUP,
        DROP_NEXT_HOP,
        DROP_TTL_EXPIRED,
        DROP_IP_EXCEPTION
    }
    ;
  endfunction

  function drop_reason_e rand_reason();
    reason_q_t list;
    list = rsv_reasons();
    return list[$urandom_range(0, list.size()-1)];
  endfunction

  function void set_drop(ita_bmqm_frame f, int reason = -1);
    f.desc.action      = ACT_DROP;
    f.desc.drop_reason = (reason < 0) ? rand_reason() : drop_reason_e'(reason);
  endfunction

  // Error mark on the last word. The descriptor's length need not match an errored frame.
  function void set_err(ita_bmqm_frame f, bit trunc);
    f.err       = 1;
    f.err_trunc = trunc;
    if ($urandom_range(0, 3) == 0) f.desc.len = len_t'($urandom);
  endfunction

  function int rand_queue();
    if ($urandom_range(0, 99) < hot_pct) return hot[$urandom_range(0, hot.size()-1)];
    return $urandom_range(0, env.tq - 1);
  endfunction

  // Percent of multicast kinds for the frame with tag id: mc_pct, except where a test leaves
  // windows without multicast kinds (the mcast test).
  virtual function int unsigned mc_pct_for(int unsigned id);
    return mc_pct;
  endfunction

  // A random frame of the test's mix; a plain one is forwarded without an error mark.
  function ita_bmqm_frame new_frame(int len = -1, bit plain = 0);
    ita_bmqm_frame f;
    int unsigned   r;
    f = new(next_id++, (len < 0) ? rand_len() : len);
    f.set_src($urandom_range(0, CFG.NPORTS));
    set_forward(f, rand_queue());
    if (!plain && (mc_pct_for(f.id) > 0) && ($urandom_range(0, 99) < mc_pct_for(f.id))) begin
      make_mc(f);
    end
    if (!plain && ($urandom_range(0, 99) < drop_pct)) set_drop(f);
    if (!plain && ($urandom_range(0, 99) < err_pct)) set_err(f, $urandom_range(0, 1));
    r = $urandom_range(0, 99);
    if (r < dly_zero_pct) f.desc_delay = 0;
    else if (r < 100 - dly_long_pct) f.desc_delay = $urandom_range(1, dly_short_max);
    else f.desc_delay = $urandom_range(dly_short_max + 1, dly_long_max);
    return f;
  endfunction

  // Hand a frame to the driver, keeping only a few queued ahead.
  task send(ita_bmqm_frame f);
    while (env.drv.todo.size() >= max_queued) @(posedge env.vif.clk);
    env.drv.todo.push_back(f);
  endtask

  task send_random(int unsigned n);
    for (int unsigned i = 0; i < n; i++) send(new_frame());
  endtask

  // Wait until the model holds no frame waiting for admission.
  task wait_admitted(longint limit = 500000);
    longint t0;
    t0 = env.vif.cyc;
    while (!env.drv.idle() || env.sb.adm_q.size() != 0 || env.sb.uc_q.size() != 0 ||
           env.sb.exp_copies.size() != 0) begin
      @(posedge env.vif.clk);
      if (env.vif.cyc - t0 > limit) begin
        error("frames not admitted");
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Table access beside the traffic
  // ---------------------------------------------------------------------------------------
  task ta_background();
    while (ta_run) begin
      env.wait_cycles($urandom_range(30, 300));
      if (!ta_run) break;
      case ($urandom_range(
          0, 9
      ))
        0: ta_status();
        1: ta_errors();
        default: ta_queue_walk();
      endcase
    end
  endtask

  task ta_status();
    ita_bmqm_ta_item           it;
    ita_bm_pkg::bm_ta_status_t s;
    it = new(TBL_BM_STATUS, 0);
    env.ta_access(it);
    s = ita_bm_pkg::bm_ta_status_t'(it.rdata);
    if (it.err || !s.init_done || (s.free_bank0 > env.ncells / 2) ||
        (s.free_bank1 > env.ncells / 2) || (s.rsvd != 0)) begin
      error($sformatf(
            "TBL_BM_STATUS err %0d free %0d/%0d init %0d",
            it.err,
            s.free_bank0,
            s.free_bank1,
            s.init_done
            ));
    end
  endtask

  // Accesses that must answer err = 1, and one to a table neither unit owns.
  task ta_errors();
    ita_bmqm_ta_item it;
    ita_bmqm_ta_item l  [$];
    it = new(TBL_QM_QUEUE, env.tq);
    l.push_back(it);
    it = new(TBL_QM_PD, env.npds);
    l.push_back(it);
    it = new(TBL_QM_QUEUE, 0, 1, '1);
    l.push_back(it);
    it = new(TBL_QM_PD, 0, 1, '1);
    l.push_back(it);
    it = new(TBL_BM_STATUS, 1);
    l.push_back(it);
    it = new(TBL_BM_STATUS, 0, 1, '1);
    l.push_back(it);
    it = new(TBL_BM_CELL, 4 * env.ncells);
    l.push_back(it);
    it = new(TBL_BM_LINK, env.ncells);
    l.push_back(it);
    it = l[$urandom_range(0, l.size()-1)];
    env.ta_access(it);
    if (!it.err)
      error($sformatf(
            "%s index %0d wr %0d answered without err", it.table_id.name(), it.index, it.wr));
    n_ta_err++;
    if ($urandom_range(0, 3) == 0) begin
      it = new(TBL_EM_CAM, 0);
      env.ta_access(it);  // the master fails it if BM or QM answers
    end
  endtask

  // Lock a queue that holds frames, read its TBL_QM_QUEUE entry and the descriptors it points
  // to (TBL_QM_PD), and the first frame's cells and link (TBL_BM_CELL, TBL_BM_LINK).
  task ta_queue_walk();
    int                       cand  [$];
    int                       q;
    ita_bmqm_ta_item          it;
    ita_qm_pkg::qm_ta_queue_t qe;
    ita_bmqm_frame            c     [$];
    int unsigned              cells;
    foreach (env.sb.mq[i]) if (env.sb.mq[i].size() > 0 && !env.sched.lock[i]) cand.push_back(i);
    if (cand.size() == 0 || env.sched.force_q >= 0 || env.sched.burst_q >= 0) return;
    q = cand[$urandom_range(0, cand.size()-1)];
    env.sched.lock[q] = 1;
    env.wait_cycles(4);
    it = new(TBL_QM_QUEUE, q);
    env.ta_access(it);
    qe = ita_qm_pkg::qm_ta_queue_t'(it.rdata);
    // The response comes two cycles after the access was served from the flops; the flops in
    // that cycle hold every enqueue of the cycles before it.
    cells = 0;
    foreach (env.sb.mq[q][i]) begin
      if (env.sb.mq[q][i].t_adm < it.t_rsp - 2) begin
        c.push_back(env.sb.mq[q][i]);
        cells += env.sb.mq[q][i].ncells();
      end
    end
    n_ta_queue++;
    if (it.in_flight) n_ta_queue_tr++;
    if (it.err || (int'(qe.pkts) != c.size()) || (int'(qe.cells) != int'(cells))) begin
      error($sformatf(
            "TBL_QM_QUEUE[%0d]: err %0d packets %0d cells %0d, model %0d/%0d",
            q,
            it.err,
            qe.pkts,
            qe.cells,
            c.size(),
            cells
            ));
    end else if (c.size() > 0) begin
      check_pd(qe.head, c[0], (c.size() > 1) ? int'(qe.nhead) : -1);
      if (c.size() > 1) check_pd(qe.nhead, c[1], -1);
      check_pd(qe.tail, c[$], -1);
      check_cells(c[0]);
    end
    env.sched.lock[q] = 0;
  endtask

  task check_pd(pd_ptr_t pd, ita_bmqm_frame f, int nxt);
    ita_bmqm_ta_item       it;
    ita_qm_pkg::qm_ta_pd_t d;
    it = new(TBL_QM_PD, pd);
    env.ta_access(it);
    d = ita_qm_pkg::qm_ta_pd_t'(it.rdata);
    n_ta_pd++;
    if (it.in_flight) n_ta_pd_tr++;
    if (it.err || (d.head != f.enq.pkt.head) || (d.ncells != f.enq.pkt.ncells) ||
        (d.len != len_t'(f.len)) || (d.mcast != f.enq.pkt.mcast) ||
        (d.src_port != f.desc.src_port) ||
        (d.ts_in != f.desc.ts) || (d.ts_enq != ts_t'(f.t_adm)) || (d.rsvd != 0) ||
        ((nxt >= 0) && (int'(d.next) != nxt))) begin
      error({
            $sformatf(
                "TBL_QM_PD[%0d] of %s: err %0d head %0d cells %0d len %0d",
                pd,
                f.str(),
                it.err,
                d.head,
                d.ncells,
                d.len
            ),
            $sformatf(
                " port %0d ts %0d/%0d next %0d (expected next %0d)",
                d.src_port,
                d.ts_in,
                d.ts_enq,
                d.next,
                nxt
            )
            });
    end
  endtask

  // A random quarter of the first cell, and for a longer frame the link to its second cell
  // and a quarter of that one.
  task check_cells(ita_bmqm_frame f);
    ita_bmqm_ta_item it;
    cell_ptr_t       c;
    c = f.enq.pkt.head;
    check_quarter(f, c, 0);
    if (f.ncells() > 1) begin
      it = new(TBL_BM_LINK, c);
      env.ta_access(it);
      n_ta_link++;
      if (it.in_flight) n_ta_link_tr++;
      if (it.err || (it.rdata >> CELL_W) != 0) error("TBL_BM_LINK answered err or high bits");
      f.exp_next[0] = cell_ptr_t'(it.rdata);
      check_quarter(f, cell_ptr_t'(it.rdata), 1);
    end
  endtask

  // Every quarter of every cell of an enqueued frame that holds its bytes, through
  // TBL_BM_CELL, following its chain through TBL_BM_LINK (chapter "Buffer manager", Tables:
  // quarter q of a cell is its bytes 16q to 16q+15); the bytes against the frame as sent.
  // Returns the quarters read.
  task automatic check_frame_cells(ita_bmqm_frame f, cell_ptr_t head, output int unsigned nqt);
    ita_bmqm_ta_item it;
    cell_ptr_t       c;
    int unsigned     off;
    nqt = 0;
    c   = head;
    for (int unsigned k = 0; k < f.ncells(); k++) begin
      if (32'(c) >= env.ncells) begin
        error($sformatf("%s: cell pointer %0d out of range", f.str(), c));
        return;
      end
      for (int unsigned qt = 0; qt < 4; qt++) begin
        off = CELL_B * k + 16 * qt;
        if (off >= f.len) break;
        it = new(TBL_BM_CELL, {c, 2'(qt)});
        env.ta_access(it);
        n_ta_cell++;
        nqt++;
        if (it.err) error("TBL_BM_CELL read answered err");
        for (int unsigned i = 0; i < 16 && off + i < f.len; i++) begin
          if (it.rdata[8*i+:8] != f.data[off+i]) begin
            error($sformatf(
                  "TBL_BM_CELL {%0d, %0d} of %s (cell %0d): byte %0d = %02h, frame byte %0d = %02h",
                  c,
                  qt,
                  f.str(),
                  k,
                  i,
                  it.rdata[8*i+:8],
                  off + i,
                  f.data[off+i]
                  ));
            break;
          end
        end
      end
      if (k + 1 < f.ncells()) begin
        it = new(TBL_BM_LINK, c);
        env.ta_access(it);
        n_ta_link++;
        if (it.err || (it.rdata >> CELL_W) != 0) error("TBL_BM_LINK answered err or high bits");
        f.exp_next[k] = cell_ptr_t'(it.rdata);
        c = cell_ptr_t'(it.rdata);
      end
    end
  endtask

  task check_quarter(ita_bmqm_frame f, cell_ptr_t c, int unsigned k);
    ita_bmqm_ta_item it;
    int unsigned     qt;
    int unsigned     off;
    if (32'(c) >= env.ncells) begin
      error($sformatf("%s: cell pointer %0d out of range", f.str(), c));
      return;
    end
    qt  = $urandom_range(0, 3);
    off = CELL_B * k + 16 * qt;
    if (off >= f.len) begin
      qt  = 0;
      off = CELL_B * k;
    end
    it = new(TBL_BM_CELL, {c, 2'(qt)});
    env.ta_access(it);
    n_ta_cell++;
    if (it.in_flight) n_ta_cell_tr++;
    if (it.err) error("TBL_BM_CELL read answered err");
    for (int unsigned i = 0; i < 16 && off + i < f.len; i++) begin
      if (it.rdata[8*i+:8] != f.data[off+i]) begin
        error($sformatf(
              "TBL_BM_CELL {%0d, %0d} of %s: byte %0d = %02h, frame byte %0d = %02h",
              c,
              qt,
              f.str(),
              i,
              it.rdata[8*i+:8],
              off + i,
              f.data[off+i]
              ));
        break;
      end
    end
  endtask

  task run();
    if (mc_pct > 0 || lists) program_lists();
    body();
    env.drain();
    env.leak_check("end of run");
    env.report(lat_byp, lat_d2e);
    $write("SUMMARY table access checks: %0d queue entries, %0d descriptors, ", n_ta_queue,
           n_ta_pd);
    $display("%0d cell quarters, %0d links, %0d error answers", n_ta_cell, n_ta_link, n_ta_err);
    $write("SUMMARY of them with frames in flight: %0d queue entries, %0d descriptors, ",
           n_ta_queue_tr, n_ta_pd_tr);
    $display("%0d cell quarters, %0d links", n_ta_cell_tr, n_ta_link_tr);
    check_goals();
  endtask

  // Coverage goals of the test, after the run.
  virtual function void check_goals();
  endfunction
endclass : ita_bmqm_test_base
