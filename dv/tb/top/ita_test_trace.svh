// ita_test_trace: the packet tracer (chapter "Packet tracer") against the model's records of traced
// frames (ita_mdl_trace), under background traffic.
//
// First the accesses the chapter answers with err (a write of STATUS or of a record, a slot or an
// entry out of range). Setup: the bridging setup with flood groups (the group of MAC_GROUP holds
// ports 0 and 2), the routing setup; the last MAC port (M) has the ingress mirror flag and the
// mirror copy goes to port 1, last queue, whose admission is closed (TBL_BM_QADM ALPHA 15, RESERVE
// 0: the buffer manager chapter admits nothing there); a group with source exclusion whose only
// entry is port 0, reached by MAC_EXCL. Traffic classes are all 0, so background frames use queue 0
// only; background frames come from the MAC ports other than M (random destinations, floods and
// traps included, no header faults), with random gaps. Traced frames come from the CPU inject port,
// one kind after the other: bridged unicast (pipeline mode, as received on a MAC port), flooded
// (unknown destination), routed (IPv4, IPv6 or MPLS to the router MAC: routed, trapped or dropped
// as the routes say), multicast (MAC_GROUP), trapped (MAC_TRAP), dropped at the resolver
// (MAC_DISCARD), dropped at admission (directed to the closed queue), a copy dropped at the
// replicator (from M: the mirror copy to the closed queue), no copy at all at the replicator
// (MAC_EXCL from port 0), directed to a random port and queue (the CPU port included), and dropped
// by the aggregator (a runt, an inject header directed to a port above the CPU port). Batches: each
// batch clears the tracer (stop mode), sends traced frames whose predicted records fit in the
// record RAM (at most 120 on the Edge-switch) among background frames, drains, then: WPTR and
// WRITTEN equal the predicted records, LOST_FULL and LOST_BUSY are 0, COMPLETE equals the predicted
// records with LAST, every record read by table access equals the model's record for that frame and
// stage (ita_mdl_trace::compare, with its ordering, cell and sojourn checks), IRQ_OBS_TRACE was set
// (cleared before the batch) exactly when a record with LAST was predicted. A first batch of
// background frames alone leaves no record and no interrupt. Then a stop-mode batch with more
// records than slots (FULL, WRITTEN the slots, LOST_FULL the rest, every record read equal to a
// predicted one) and a wrap-mode batch (WRAPPED, nothing lost, WPTR the records modulo the slots,
// every record read equal to a predicted one). Every copy that the model predicts enqueued must
// have left the switch (scoreboard), every copy to the closed queue must not have. At the end the
// counters are reconciled with the scoreboard (non-strict: the closed queue's admission drops are
// drops the scoreboard counts as untimed).
// Plusargs: +batches=N (default 6), +bg=N background frames per traced frame (default 3).
class ita_test_trace extends ita_test_base;
  typedef enum int unsigned {
    K_BRIDGED   = 0,
    K_FLOOD     = 1,
    K_ROUTED    = 2,
    K_GROUP     = 3,
    K_TRAP      = 4,
    K_RSV_DROP  = 5,
    K_ADM_DROP  = 6,
    K_MCR_DROP  = 7,
    K_MCR_EMPTY = 8,
    K_DIRECTED  = 9,
    K_ING_RUNT  = 10,
    K_ING_HDR   = 11
  } kind_e;
  localparam int unsigned NUM_KINDS = 12;
  localparam bit [47:0] MAC_EXCL = 48'h02_e0_00_00_00_01;
  localparam int unsigned IRQ_TRACE_BIT = 13;

  int unsigned batches;
  int unsigned bg;
  int unsigned slots;
  int unsigned mport;  // source port with the ingress mirror flag
  int unsigned cl_port;  // port of the closed queue
  int unsigned cl_queue;
  ita_bridge_setup bs;
  ita_route_setup rs;
  ita_seq_unicast su;
  ita_seq_routed sr;
  int unsigned next_trace_id;
  int unsigned next_kind;
  longint unsigned kind_sent[int unsigned];
  ita_mdl_expect traced[$];  // every traced frame sent (scoreboard check at the end)
  longint unsigned recs_checked;

  function new(ita_cfg_pkg::cfg_t cfg);
    super.new("trace", cfg);
    if (!$value$plusargs("batches=%d", batches)) batches = 6;
    if (!$value$plusargs("bg=%d", bg)) bg = 3;
    next_trace_id = 1;
    next_kind = 0;
    recs_checked = 0;
  endfunction

  // An Ethernet / IPv4 / UDP frame from host 0 of port src to da, untagged, tagged with id.
  local function ita_frame frame_to(int unsigned src, bit [47:0] da, int unsigned len);
    ita_frame f;
    f = ita_seq_fixed::udp_frame(env.new_id(), src, (src + 1) % env.cfg.nports, len);
    // Destination MAC: bytes 0 to 5
    for (int unsigned i = 0; i < 6; i++) f.data[i] = da[47-8*i-:8];
    return f;
  endfunction

  // Makes f an inject frame with the trace flag: pipeline mode as received on port as_port,
  // or directed to port and queue.
  local function void as_inject(ita_frame f, ita_pkg::inject_mode_e mode, int unsigned port,
                                int unsigned queue);
    f.src_port  = env.cfg.cpu_port;
    f.inj_mode  = mode;
    f.inj_port  = port;
    f.inj_queue = (mode == ita_pkg::INJ_DIRECTED) ? queue : 0;
    f.trace     = 1'b1;
    f.trace_id  = next_trace_id;
    next_trace_id++;
  endfunction

  // The next traced frame, of the next kind.
  local function ita_frame traced_frame();
    ita_frame f;
    kind_e k;
    int unsigned as_p;
    int unsigned dst;
    k = kind_e'(next_kind % NUM_KINDS);
    next_kind++;
    as_p = $urandom_range(env.cfg.nports - 1);
    dst  = (as_p + 1 + $urandom_range(env.cfg.nports - 2)) % env.cfg.nports;
    case (k)
      K_BRIDGED: f = frame_to(as_p, ita_bridge_setup::host_mac(dst, 0), 60 + $urandom_range(200));
      K_FLOOD: f = frame_to(as_p, ita_bridge_setup::MAC_UNKNOWN | 48'($urandom_range(255)), 100);
      K_ROUTED: f = sr.gen_frame(as_p);
      K_GROUP: f = frame_to(as_p, ita_bridge_setup::MAC_GROUP, 60 + $urandom_range(200));
      K_TRAP: f = frame_to(as_p, ita_bridge_setup::MAC_TRAP, 60 + $urandom_range(200));
      K_RSV_DROP: f = frame_to(as_p, ita_bridge_setup::MAC_DISCARD, 60 + $urandom_range(200));
      K_MCR_DROP: begin
        as_p = mport;
        dst  = (mport + 1) % env.cfg.nports;
        f    = frame_to(as_p, ita_bridge_setup::host_mac(dst, 0), 60 + $urandom_range(200));
      end
      K_MCR_EMPTY: begin
        as_p = 0;
        f    = frame_to(as_p, MAC_EXCL, 60 + $urandom_range(200));
      end
      default: f = frame_to(as_p, ita_bridge_setup::host_mac(dst, 0), 60 + $urandom_range(200));
    endcase
    if (k == K_ING_RUNT) begin
      // A runt: the first 20 to 59 bytes of the frame (no tag: the scoreboard needs none for
      // a frame dropped at ingress)
      int unsigned n;
      n = 20 + $urandom_range(39);
      while (f.data.size() > n) void'(f.data.pop_back());
      f.stack_name = "runt";
    end
    if (k == K_ADM_DROP) as_inject(f, ita_pkg::INJ_DIRECTED, cl_port, cl_queue);
    else if (k == K_ING_HDR)
      as_inject(f, ita_pkg::INJ_DIRECTED, env.cfg.cpu_port + 1 + $urandom_range(2), 0);
    else if (k == K_DIRECTED) begin
      int unsigned p;
      int unsigned q;
      p = $urandom_range(env.cfg.cpu_port);
      q = $urandom_range(env.cfg.nqueues - 1);
      if (p == cl_port && q == cl_queue) q = 0;
      as_inject(f, ita_pkg::INJ_DIRECTED, p, q);
    end else as_inject(f, ita_pkg::INJ_PIPELINE, as_p, 0);
    if (!kind_sent.exists(k)) kind_sent[k] = 0;
    kind_sent[k]++;
    return f;
  endfunction

  // A background frame from a MAC port other than the mirror port.
  local function ita_frame background();
    int unsigned src;
    src = $urandom_range(env.cfg.nports - 2);
    if (src >= mport) src++;
    return su.gen_frame(src);
  endfunction

  local task trc_ctrl(bit en, bit wrap, bit clr);
    bit [127:0] d;
    d = '0;
    d[0] = en;
    d[1] = wrap;
    d[8] = clr;
    env.regs.ta_write(ita_pkg::TBL_OBS_TRC_CTRL, 0, d);
  endtask

  local task trc_status(output bit [127:0] st, output bit [31:0] complete);
    bit [127:0] d;
    env.regs.ta_read(ita_pkg::TBL_OBS_TRC_CTRL, 1, st);
    env.regs.ta_read(ita_pkg::TBL_OBS_TRC_CTRL, 2, d);
    complete = d[31:0];
  endtask

  // Reads slots 0 to n - 1; a slot that is not VALID is a fault.
  local task read_records(int unsigned n, ref ita_mdl_trace_rec got[$]);
    got.delete();
    for (int unsigned s = 0; s < n; s++) begin
      bit [127:0] d;
      bit err;
      env.regs.ta_access(ita_pkg::TBL_OBS_TRC_REC, s, 1'b0, 1'b0, '0, d, err, 1'b0, 1'b0);
      if (!d[85]) begin
        fail($sformatf("trace slot %0d below the write pointer reads VALID 0", s));
        continue;
      end
      got.push_back(ita_mdl_trace_rec::from_word(d, s));
    end
  endtask

  local function bit irq_trace_bit(bit [31:0] v);
    return v[IRQ_TRACE_BIT];
  endfunction

  // Compares the read records with the model's of the frames of a batch; with subset, model
  // records without a read record are not faults (records lost or overwritten by design).
  local function void check_records(string what, ita_mdl_expect xs[$], ita_mdl_trace_rec got[$],
                                    bit subset);
    ita_mdl_trace_rec by_id[int unsigned][$];
    int unsigned ids[int unsigned];
    foreach (got[i]) by_id[got[i].id].push_back(got[i]);
    foreach (xs[i]) begin
      ita_mdl_trace_rec exp[$];
      ita_mdl_trace_rec g[$];
      string msgs[$];
      int unsigned bad;
      env.mdl.trc.records(xs[i], exp);
      ids[xs[i].frm.trace_id] = 1;
      if (by_id.exists(xs[i].frm.trace_id)) g = by_id[xs[i].frm.trace_id];
      bad = env.mdl.trc.compare(exp, g, msgs);
      recs_checked += g.size();
      foreach (msgs[m]) begin
        if (subset && msgs[m].substr(0, 19) == "no read record equal") begin
          bad--;
          continue;
        end
        $display("%s: %s: trace id %0d (%s): %s", name, what, xs[i].frm.trace_id,
                 xs[i].frm.stack_name, msgs[m]);
      end
      if (bad != 0)
        fail($sformatf("%s: trace id %0d: %0d record faults", what, xs[i].frm.trace_id, bad));
    end
    foreach (by_id[id]) begin
      if (!ids.exists(id)) begin
        foreach (by_id[id][j])
        $display(
            "%s: %s: record of no traced frame of the batch: %s", name, what, by_id[id][j].brief()
        );
        fail($sformatf(
             "%s: %0d records with trace id %0d, no such frame in the batch",
             what,
             by_id[id].size(),
             id
             ));
      end
    end
  endfunction

  // Predicted records and records with LAST of a frame.
  local function void count_records(ita_mdl_expect x, output int unsigned n,
                                    output int unsigned nlast);
    ita_mdl_trace_rec exp[$];
    env.mdl.trc.records(x, exp);
    n = exp.size();
    nlast = 0;
    foreach (exp[i]) if (exp[i].last) nlast++;
  endfunction

  // One batch: traced frames whose records add up to about budget, each after bg background
  // frames; mode 0 stop and fit, 1 stop and overfill, 2 wrap and overfill.
  local task batch(string what, int unsigned budget, int unsigned mode);
    ita_mdl_expect xs[$];
    int unsigned total;
    int unsigned nlast;
    bit [31:0] irq;
    bit [127:0] st;
    bit [31:0] complete;
    ita_mdl_trace_rec got[$];
    bit ok;
    trc_ctrl(1'b1, mode == 2, 1'b1);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_TRACE_BIT);
    total = 0;
    nlast = 0;
    while (budget > 0) begin
      ita_frame f;
      ita_mdl_expect x;
      int unsigned n;
      int unsigned nl;
      f = traced_frame();
      // The records of the frame, known before it is sent: skip a frame that would not fit
      x = env.mdl.predict(f.copy());
      count_records(x, n, nl);
      if (mode == 0 && n > budget) begin
        if (total > 0) break;
        continue;
      end
      repeat (bg) void'(env.send(background()));
      x = env.send(f);
      xs.push_back(x);
      traced.push_back(x);
      total += n;
      nlast += nl;
      budget = (n >= budget) ? 0 : budget - n;
    end
    repeat (bg) void'(env.send(background()));
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail($sformatf("%s: traffic did not drain", what));
    trc_status(st, complete);
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, irq);
    $display("%s: %s: %0d traced frames, %0d records predicted (%0d with LAST); WPTR %0d %s%s%s",
             name, what, xs.size(), total, nlast, st[15:0],
             $sformatf("WRITTEN %0d LOST_FULL %0d LOST_BUSY %0d COMPLETE %0d", st[63:32],
                       st[95:64], st[127:96], complete), st[16] ? " WRAPPED" : "",
             st[17] ? " FULL" : "");
    if (st[127:96] != 0) fail($sformatf("%s: LOST_BUSY %0d", what, st[127:96]));
    if (complete != nlast)
      fail($sformatf("%s: COMPLETE %0d, predicted %0d", what, complete, nlast));
    if (irq_trace_bit(irq) != (nlast != 0))
      fail($sformatf(
           "%s: IRQ_OBS_TRACE %0d with %0d records with LAST predicted",
           what,
           irq_trace_bit(
               irq
           ),
           nlast
           ));
    case (mode)
      0: begin
        // The batch fits: every record written; exactly filled, the pointer is back at 0 and
        // FULL is set
        if (st[15:0] != total % slots || st[63:32] != total || st[95:64] != 0 || st[16] ||
            st[17] != (total == slots))
          fail($sformatf(
               "%s: status WPTR %0d WRITTEN %0d LOST_FULL %0d FULL %0d, %0d %s",
               what,
               st[15:0],
               st[63:32],
               st[95:64],
               st[17],
               total,
               "records predicted"
               ));
        // The slots written (fewer than predicted where records were lost)
        read_records(st[17] ? slots : st[15:0], got);
        check_records(what, xs, got, 1'b0);
      end
      1: begin
        if (total <= slots) fail($sformatf("%s: %0d records do not overfill", what, total));
        if (!st[17] || st[63:32] != slots || st[95:64] != total - slots || st[16])
          fail($sformatf(
               "%s: stop mode: FULL %0d WRITTEN %0d LOST_FULL %0d, %0d slots, %0d %s",
               what,
               st[17],
               st[63:32],
               st[95:64],
               slots,
               total,
               "records predicted"
               ));
        read_records(slots, got);
        check_records(what, xs, got, 1'b1);
      end
      default: begin
        if (total <= slots) fail($sformatf("%s: %0d records do not overfill", what, total));
        if (!st[16] || st[17] || st[63:32] != total || st[95:64] != 0 || st[15:0] != total % slots)
          fail($sformatf(
               "%s: wrap mode: WRAPPED %0d FULL %0d WRITTEN %0d WPTR %0d, %0d %s",
               what,
               st[16],
               st[17],
               st[63:32],
               st[15:0],
               total,
               "records predicted"
               ));
        read_records(slots, got);
        check_records(what, xs, got, 1'b1);
      end
    endcase
  endtask

  virtual task body();
    bit ok;
    bit [31:0] irq;
    bit [127:0] st;
    bit [31:0] complete;
    int unsigned budget;
    reset_all(40, 20);
    init();
    slots = env.cfg.cfg.TRACE_RECORDS;
    // Accesses the chapter answers with err: a write of STATUS, a record slot at or above the
    // slots, a write of a record, an entry index bit above bit 1
    begin
      bit [127:0] d;
      bit err;
      env.regs.ta_access(ita_pkg::TBL_OBS_TRC_CTRL, 1, 1'b1, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_TRC_REC, slots, 1'b0, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_TRC_REC, 0, 1'b1, 1'b0, '0, d, err, 1'b1);
      env.regs.ta_access(ita_pkg::TBL_OBS_TRC_CTRL, 4, 1'b0, 1'b0, '0, d, err, 1'b1);
    end
    mport    = env.cfg.nports - 1;
    cl_port  = 1;
    cl_queue = env.cfg.nqueues - 1;
    bs = new();
    bs.floods = 1'b1;
    bs.grp_ports = 9'h005;
    bs.randomize_tc = 1'b0;
    bs.mirror_port = mport;
    bs.mir_port = cl_port;
    bs.mir_queue = cl_queue;
    bs.apply(env);
    rs = new();
    rs.apply(env);
    // The group with source exclusion: one entry, port 0, at the last list entry
    begin
      ita_mdl_tables::group_t g;
      ita_mdl_tables::rep_t e;
      int unsigned gi;
      int unsigned a;
      gi = env.cfg.cfg.NGROUPS - 1;
      a = env.cfg.cfg.REP_ENTRIES - 1;
      e = '{port: 0, untagged: 1'b1, vid: ita_bridge_setup::VID_UNTAGGED, routed: 0, nhop: 0};
      env.mdl.tbl.rep[a] = e;
      env.regs.set_rep(a, e);
      g = '{base: a, len: 1, excl_src: 1'b1};
      env.mdl.tbl.group[gi] = g;
      env.regs.set_group(gi, g);
      bs.entry(env, ita_bridge_setup::VID_UNTAGGED, MAC_EXCL, ita_pkg::EMD_GROUP, gi);
    end
    // Admission closed for the mirror queue (ALPHA 15, RESERVE 0)
    env.regs.set_bm_qadm(env.cfg.qid(cl_port, cl_queue), 15, 0);
    env.mdl.trc.closed[env.cfg.qid(cl_port, cl_queue)] = 1'b1;
    su = new(env, bs);
    su.herr_pct = 0;
    su.beyond_pct = 0;
    su.oversize_pct = 0;
    su.len_cap = edge_cfg ? 1000 : 300;
    sr = new(env, rs);
    sr.len_max = edge_cfg ? 600 : 300;
    random_agents(80);
    for (int unsigned p = 0; p < env.cfg.nports; p++) begin
      env.mon[p].pause_long_pct = 0;
      env.drv[p].idle_max = edge_cfg ? 24 : 96;
    end
    env.cpu.trap_ready_pct = 100;
    // The closed queue's drops are drops the model's scoreboard cannot place (untimed)
    env.mdl.lossy = 1'b1;
    // Background alone: no record, no interrupt
    trc_ctrl(1'b1, 1'b0, 1'b1);
    env.regs.write_reg(ita_regs_pkg::REG_IRQ_STATUS, 32'd1 << IRQ_TRACE_BIT);
    repeat (4 * bg) void'(env.send(background()));
    env.drain(20000, 64'd3_000_000, ok);
    if (!ok) fail("background batch: traffic did not drain");
    trc_status(st, complete);
    env.regs.read_reg(ita_regs_pkg::REG_IRQ_STATUS, irq);
    if (st[63:32] != 0 || st[15:0] != 0 || complete != 0 || irq_trace_bit(irq))
      fail($sformatf(
           "background alone: WRITTEN %0d WPTR %0d COMPLETE %0d IRQ_OBS_TRACE %0d",
           st[63:32],
           st[15:0],
           complete,
           irq_trace_bit(
               irq
           )
           ));
    // Batches that fit
    budget = (slots < 120) ? slots : 120;
    for (int unsigned b = 0; b < batches; b++) batch($sformatf("batch %0d", b), budget, 0);
    // Overfilled, stop mode, then wrap mode
    batch("stop mode overfilled", slots + slots / 2, 1);
    batch("wrap mode overfilled", slots + slots / 2, 2);
    foreach (kind_sent[k])
      $display("%s: traced frames of kind %s: %0d", name, kind_e'(k), kind_sent[k]);
    for (int unsigned k = 0; k < NUM_KINDS; k++)
      if (!kind_sent.exists(k)) fail($sformatf("no traced frame of kind %s", kind_e'(k)));
    $display("%s: %0d records read and compared", name, recs_checked);
    // Egress fates of the traced frames against the records' prediction
    env.sb.finish();
    foreach (traced[i]) begin
      foreach (traced[i].copies[c]) begin
        ita_mdl_copy cp;
        bit closed;
        cp = traced[i].copies[c];
        closed = env.mdl.trc.is_closed(cp.qid);
        if (!closed && cp.delivered() && cp.state != ita_mdl_copy::CS_RECEIVED)
          fail($sformatf("traced frame %0d: %s not received", traced[i].frm.trace_id, cp.brief()));
        if (closed && cp.state == ita_mdl_copy::CS_RECEIVED)
          fail($sformatf(
               "traced frame %0d: %s received from a closed queue",
               traced[i].frm.trace_id,
               cp.brief()
               ));
      end
    end
    check_counters(1'b0);
  endtask
endclass : ita_test_trace
