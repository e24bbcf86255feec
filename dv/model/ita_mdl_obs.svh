// ita_mdl_obs: the observability unit's queue watermarks and latency histograms as the model
// computes them from the enqueues and dequeues it is shown, cycle by cycle (chapters
// "Observability unit", "Latency histograms and watermarks", and "Queue manager", "Function"
// and "Pipeline and latency"). The environment calls step() once per core cycle, in cycle
// order, with what it saw in that cycle: the queue manager's enqueue, dequeue request and
// dequeue response and the table-access request bus. Nothing is taken from the design's
// registers: occupancy, latencies and bins are the model's own.
//
// Occupancy of queue q in cycle t (the queue manager's cell count, "Occupancy"): the cells of
// every packet enqueued into q up to cycle t-1, less those of every packet whose dequeue was
// requested up to cycle t-2 (an enqueue counts from the cycle after it; a dequeued packet's
// cells are subtracted two cycles after the request). A packet's cells are its length in
// 64-byte cells (chapter "Buffer manager", "Cells"); the dequeue takes the head of the
// queue's list (lists are in enqueue order).
// Watermark read of TBL_OBS_WM in request cycle R: MAX = the highest occupancy from the
// cycle before the last clear's request (or from reset) up to cycle R-1; CUR = the occupancy
// of cycle R-1; with clr, MAX restarts from the occupancy of cycle R-1.
// Histogram: a dequeue response in cycle d of a packet enqueued in cycle e has latency d - e
// (the timestamp counts core cycles); its bin is the number of edges E0..E6 at or below the
// latency; the bin event is issued in BANK_HIST in cycle d + 3. Edges are taken from the
// writes of TBL_OBS_CTRL entries 1 to 7 seen on the request bus, in the cycle of the request
// (tests change them only while no dequeue is in flight).
// Snapshot (write of TBL_OBS_CTRL entry 0 in cycle R): the snapshot cycle is R + 1; a bin
// holds every event issued up to that cycle, less what clear-reads took out before it.
// Live bin reads (check_hist): the access issues in the bank at R + 1 at the earliest and
// after a wait the chapter bounds but does not fix, so a read under traffic lies between the
// events issued before R + 1 and those issued by the time of the answer; at quiescence both
// are the same and the read is exact. A clear-read's value leaves the live entry.
// Buffer-wide occupancy (check_wm, buffer entry): it depends on cell allocation and freeing
// inside the buffer manager, which this model does not follow. The model keeps the cells of
// the frames that some queue holds (inq_cells; a multicast frame's cells once, its copies
// told by their head cell), a lower bound of the used cells in every cycle: a frame's cells
// are allocated before its enqueue and freed after its dequeue response. With buf_exact (set
// by a test while no cell can have been freed since the last clear and no frame is in
// flight) MAX and CUR are expected equal to those values.
class ita_mdl_obs;
  localparam int unsigned CELL_B = 64;
  localparam int unsigned BINS = 8;
  localparam int unsigned EDGES = 7;
  localparam int unsigned HIST_EVT_LAT = 3;  // dequeue response to the bank's event
  localparam int unsigned DEQ_LAT = 2;  // dequeue request to response (QM_DEQ_LAT)
  localparam int unsigned DEQ_SUB_LAT = 2;  // dequeue request to the cell count's decrease

  typedef struct {
    longint unsigned enq_cycle;
    int unsigned     cells;
    int unsigned     len;
    bit              mcast;
    int unsigned     head;
  } pkt_t;
  typedef struct {
    longint unsigned cycle;
    int unsigned     q;
    int              delta;
    bit              mcast;
    int unsigned     head;
  } delta_t;
  typedef struct {
    longint unsigned cycle;
    int unsigned     q;
    int unsigned     bin;
  } hevt_t;
  typedef struct {
    longint unsigned cycle;
    int unsigned     q;
    pkt_t            p;
  } deq_t;
  // One expected answer of TBL_OBS_WM (per request, in request order)
  typedef struct {
    longint unsigned cycle;
    bit              buffer;
    int unsigned     q;
    bit              clr;
    int unsigned     max;     // queue: exact; buffer: the lower bound (in-queue cells)
    int unsigned     cur;     // queue: exact; buffer: in-queue cells of cycle R-1
  } wm_exp_t;
  // One read of TBL_OBS_HIST seen on the bus (in request order)
  typedef struct {
    longint unsigned cycle;
    int unsigned     q;
    int unsigned     bin;
    bit              clr;
    bit              snap;
    longint unsigned lo;     // live read: events issued before the access can issue, less cleared
  } hist_exp_t;

  ita_mdl_cfg cfg;
  int unsigned nq;
  int unsigned errors;
  pkt_t ql[][$];  // per queue: packets enqueued, not yet dequeue-requested
  int unsigned occ[];  // occupancy of the cycle last stepped
  int unsigned wm_max[];  // MAX register: up to the cycle last stepped
  // Buffer lower bound: cells of the frames in queues (a multicast frame once)
  int unsigned inq_cells;
  int unsigned inq_max;  // highest inq_cells since the last clear of the buffer entry
  int unsigned mc_refs[int unsigned];  // multicast head cell -> copies counted in queues
  longint unsigned edge_val[EDGES];
  longint unsigned deq_q[];  // dequeue responses per queue (a test may reset them)
  longint unsigned hist_issued[][BINS];  // bin events issued up to the cycle last stepped
  longint unsigned hist_cleared[][BINS];  // taken out by clear-reads (the test reports them)
  hevt_t hpend[$];
  hevt_t recent[$];  // the last bin events issued
  // Bins with an event issued within NEAR cycles of the last snapshot cycle (either side):
  // where a snapshot's cut shows a one-cycle error
  localparam int unsigned NEAR = 4;
  int unsigned snap_near[$];  // {q, bin} as q * BINS + bin
  delta_t dpend[$];
  deq_t deq_wait[$];
  wm_exp_t wm_exp[$];
  hist_exp_t hist_exp[$];
  // The bins of the last snapshot (request cycle snap_cycle), less what clear-reads took out
  // before it; zero before the first snapshot
  longint unsigned snap_bins[][BINS];
  longint unsigned snap_cycle;
  longint unsigned snaps;
  // The buffer-wide entry is exact (the test's fill phase: no frame in flight, nothing freed
  // since the last clear while frames were held): MAX and CUR equal the in-queue cells
  bit buf_exact;
  longint unsigned last_cycle;
  bit started;
  // The enqueue timestamp of the dequeued packets against the model's enqueue cycles: the
  // difference stays the same (the timestamp counts core cycles from the core reset)
  bit [31:0] ts_off;
  bit ts_off_known;
  // Statistics
  longint unsigned enqs;
  longint unsigned deqs;
  longint unsigned bypass;  // dequeue request in the cycle of the enqueue into an empty queue
  longint unsigned lat_min;
  longint unsigned lat_max;
  longint unsigned bin_hits[BINS];

  function new(ita_mdl_cfg c);
    cfg = c;
    nq  = c.total_queues();
    reset();
  endfunction

  // Reset values of the unit (core-domain reset): empty queues, edges 8 << i, bins zero.
  function void reset();
    ql = new[nq];
    occ = new[nq];
    wm_max = new[nq];
    hist_issued = new[nq];
    hist_cleared = new[nq];
    snap_bins = new[nq];
    deq_q = new[nq];
    foreach (occ[q]) begin
      occ[q]    = 0;
      deq_q[q] = 0;
      wm_max[q] = 0;
      for (int unsigned b = 0; b < BINS; b++) begin
        hist_issued[q][b]  = 0;
        hist_cleared[q][b] = 0;
        snap_bins[q][b]    = 0;
      end
    end
    for (int unsigned i = 0; i < EDGES; i++) edge_val[i] = 64'd8 << i;
    mc_refs.delete();
    inq_cells = 0;
    inq_max   = 0;
    hpend.delete();
    recent.delete();
    snap_near.delete();
    dpend.delete();
    deq_wait.delete();
    wm_exp.delete();
    hist_exp.delete();
    snaps = 0;
    snap_cycle = 0;
    buf_exact = 1'b0;
    started = 1'b0;
    ts_off_known = 1'b0;
    errors = 0;
    enqs = 0;
    deqs = 0;
    bypass = 0;
    lat_min = '1;
    lat_max = 0;
    foreach (bin_hits[b]) bin_hits[b] = 0;
  endfunction

  function void error(string msg);
    errors++;
    $error("mdl_obs: %s", msg);
  endfunction

  static function int unsigned cells_of(int unsigned len);
    return (len + CELL_B - 1) / CELL_B;
  endfunction

  function int unsigned bin_of(longint unsigned lat);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < EDGES; i++) if (edge_val[i] <= lat) n++;
    return n;
  endfunction

  // One core cycle t. enq, deq and rsp are the queue manager's enqueue, dequeue request and
  // dequeue response as sampled in t; ta the table-access request of t.
  function void step(longint unsigned t, ita_pkg::enq_req_t enq, ita_pkg::deq_req_t deq,
                     ita_pkg::deq_rsp_t rsp, ita_pkg::ta_req_t ta);
    if (started && t != last_cycle + 1)
      error($sformatf("cycle %0d stepped after %0d (a cycle was missed)", t, last_cycle));
    started    = 1'b1;
    last_cycle = t;
    // 1. A request in t sees the registers as they stand after t-1.
    if (ta.vld) request(t, ta);
    // 2. The occupancy of cycle t (the MAX registers follow it) and the bin events issued in t.
    while (dpend.size() > 0 && dpend[0].cycle <= t) begin
      delta_t d;
      d = dpend.pop_front();
      apply_delta(d);
      if (occ[d.q] > wm_max[d.q]) wm_max[d.q] = occ[d.q];
    end
    if (inq_cells > inq_max) inq_max = inq_cells;
    while (hpend.size() > 0 && hpend[0].cycle <= t) begin
      hevt_t h;
      h = hpend.pop_front();
      hist_issued[h.q][h.bin]++;
      recent.push_back(h);
      if (recent.size() > 64) void'(recent.pop_front());
    end
    // 3. The enqueue and dequeue request of t (the enqueue first: a dequeue of an empty queue
    // in the enqueue's cycle takes the packet being enqueued).
    if (enq.vld) take_enq(t, enq);
    if (deq.vld) take_deq(t, deq);
    // 4. The dequeue response of t.
    if (rsp.vld) take_rsp(t, rsp);
  endfunction

  local function void apply_delta(delta_t d);
    if (d.delta < 0 && occ[d.q] < -d.delta) begin
      error($sformatf("queue %0d: occupancy below zero", d.q));
      occ[d.q] = 0;
    end else occ[d.q] = int'(occ[d.q]) + d.delta;
    // Buffer lower bound: a multicast frame's cells count while any copy is queued
    if (!d.mcast) begin
      if (d.delta < 0 && inq_cells < -d.delta) error("in-queue cells below zero");
      else inq_cells = int'(inq_cells) + d.delta;
    end else if (d.delta > 0) begin
      if (!mc_refs.exists(d.head) || mc_refs[d.head] == 0) begin
        mc_refs[d.head] = 0;
        inq_cells += d.delta;
      end
      mc_refs[d.head]++;
    end else begin
      if (!mc_refs.exists(d.head) || mc_refs[d.head] == 0)
        error($sformatf("multicast head %0d dequeued without a copy queued", d.head));
      else begin
        mc_refs[d.head]--;
        if (mc_refs[d.head] == 0) begin
          inq_cells = int'(inq_cells) + d.delta;
          mc_refs.delete(d.head);
        end
      end
    end
  endfunction

  local function void push_delta(delta_t d);
    int i;
    // Keep dpend in cycle order (deltas are at most DEQ_SUB_LAT cycles ahead)
    i = dpend.size();
    while (i > 0 && dpend[i-1].cycle > d.cycle) i--;
    dpend.insert(i, d);
  endfunction

  local function void take_enq(longint unsigned t, ita_pkg::enq_req_t enq);
    pkt_t p;
    int unsigned q;
    q = cfg.qid(int'(enq.port), int'(enq.queue));
    if (q >= nq || enq.queue >= cfg.nqueues) begin
      error($sformatf("enqueue to port %0d queue %0d outside the queues", enq.port, enq.queue));
      return;
    end
    p.enq_cycle = t;
    p.len = int'(enq.pkt.len);
    p.cells = cells_of(p.len);
    p.mcast = enq.pkt.mcast;
    p.head = int'(enq.pkt.head);
    if (int'(enq.pkt.ncells) != p.cells)
      error($sformatf(
            "enqueue to queue %0d: %0d bytes in %0d cells, the frame takes %0d",
            q,
            p.len,
            enq.pkt.ncells,
            p.cells
            ));
    ql[q].push_back(p);
    push_delta('{cycle: t + 1, q: q, delta: int'(p.cells), mcast: p.mcast, head: p.head});
    enqs++;
  endfunction

  local function void take_deq(longint unsigned t, ita_pkg::deq_req_t deq);
    pkt_t p;
    int unsigned q;
    q = cfg.qid(int'(deq.port), int'(deq.queue));
    if (q >= nq || ql[q].size() == 0) begin
      error($sformatf("dequeue request of queue %0d, which holds no packet", q));
      return;
    end
    p = ql[q].pop_front();
    if (p.enq_cycle == t) bypass++;
    push_delta('{cycle: t + DEQ_SUB_LAT, q: q, delta: -int'(p.cells), mcast: p.mcast,
               head: p.head});
    deq_wait.push_back('{cycle: t, q: q, p: p});
  endfunction

  local function void take_rsp(longint unsigned t, ita_pkg::deq_rsp_t rsp);
    deq_t d;
    longint unsigned lat;
    int unsigned b;
    int unsigned q;
    q = cfg.qid(int'(rsp.port), int'(rsp.queue));
    if (deq_wait.size() == 0) begin
      error($sformatf("dequeue response of queue %0d without a request", q));
      return;
    end
    d = deq_wait.pop_front();
    if (d.cycle + DEQ_LAT != t || d.q != q || d.p.len != int'(rsp.pkt.len))
      error($sformatf(
            "dequeue response in cycle %0d: queue %0d, %0d bytes; %s %0d: queue %0d, %0d bytes",
            t,
            q,
            rsp.pkt.len,
            "the request of cycle",
            d.cycle,
            d.q,
            d.p.len
            ));
    if (!ts_off_known) begin
      ts_off = 32'(d.p.enq_cycle) - 32'(rsp.pkt.ts_enq);
      ts_off_known = 1'b1;
    end else if (32'(d.p.enq_cycle) - 32'(rsp.pkt.ts_enq) != ts_off)
      error($sformatf(
            "queue %0d: enqueue timestamp %0d of the packet enqueued in cycle %0d %s",
            d.q,
            rsp.pkt.ts_enq,
            d.p.enq_cycle,
            "is not the timestamp of that cycle"
            ));
    lat = t - d.p.enq_cycle;
    b   = bin_of(lat);
    if (lat > lat_max) lat_max = lat;
    if (lat < lat_min) lat_min = lat;
    bin_hits[b]++;
    hpend.push_back('{cycle: t + HIST_EVT_LAT, q: d.q, bin: b});
    deq_q[d.q]++;
    deqs++;
  endfunction

  // Requests of the observability unit's watermark and control tables.
  local function void request(longint unsigned t, ita_pkg::ta_req_t ta);
    int unsigned idx;
    idx = int'(ta.index);
    if (ta.table_id == ita_pkg::TBL_OBS_WM && !ta.wr) begin
      wm_exp_t w;
      w.cycle = t;
      w.clr = ta.clr;
      w.buffer = idx[7];
      w.q = idx[6:0];
      if (idx >= 256 || (w.buffer && w.q != 0) || (!w.buffer && w.q >= nq)) return;
      if (w.buffer) begin
        w.max = inq_max;
        w.cur = inq_cells;
        if (w.clr) inq_max = inq_cells;
      end else begin
        w.max = wm_max[w.q];
        w.cur = occ[w.q];
        if (w.clr) wm_max[w.q] = occ[w.q];
      end
      wm_exp.push_back(w);
    end else if (ta.table_id == ita_pkg::TBL_OBS_HIST && !ta.wr) begin
      hist_exp_t h;
      h.cycle = t;
      h.snap = idx[16];
      h.clr = ta.clr;
      h.q = (idx >> 3) & 'h7f;
      h.bin = idx & 7;
      if ((idx & ~32'h1_03ff) != 0 || h.q >= nq || (h.snap && h.clr)) return;
      // The access issues in t + 1 at the earliest and counts every event issued before it
      h.lo = hist_issued[h.q][h.bin] - hist_cleared[h.q][h.bin];
      foreach (hpend[i])
      if (hpend[i].cycle <= t && hpend[i].q == h.q && hpend[i].bin == h.bin) h.lo++;
      hist_exp.push_back(h);
    end else if (ta.table_id == ita_pkg::TBL_OBS_CTRL && ta.wr) begin
      if (idx == 0) snapshot(t);
      else if (idx <= EDGES) edge_val[idx-1] = ta.wdata[31:0];
    end
  endfunction

  // The bins of a snapshot requested in cycle t (snapshot cycle t + 1).
  local function void snapshot(longint unsigned t);
    for (int unsigned q = 0; q < nq; q++)
    for (int unsigned b = 0; b < BINS; b++)
    snap_bins[q][b] = hist_issued[q][b] - hist_cleared[q][b];
    // Events issued in t and t + 1 (hist_issued is up to t - 1)
    foreach (hpend[i]) if (hpend[i].cycle <= t + 1) snap_bins[hpend[i].q][hpend[i].bin]++;
    begin
      bit seen[int unsigned];
      snap_near.delete();
      foreach (recent[i])
      if (recent[i].cycle + NEAR >= t + 1) seen[recent[i].q*BINS+recent[i].bin] = 1'b1;
      foreach (hpend[i])
      if (hpend[i].cycle <= t + 1 + NEAR) seen[hpend[i].q*BINS+hpend[i].bin] = 1'b1;
      foreach (seen[k]) snap_near.push_back(k);
    end
    snap_cycle = t;
    snaps++;
  endfunction

  // Checks the answer of the oldest TBL_OBS_WM read against the model's; returns 1 when it
  // matches (msg says what was compared either way).
  function bit check_wm(bit [127:0] d, output string msg);
    wm_exp_t w;
    int unsigned mx;
    int unsigned cu;
    bit ok;
    if (wm_exp.size() == 0) begin
      msg = "watermark answer without a request seen on the bus";
      return 1'b0;
    end
    w  = wm_exp.pop_front();
    mx = d[15:0];
    cu = d[31:16];
    if (w.buffer && !buf_exact)
      ok = mx >= w.max && cu >= w.cur && mx >= cu && mx <= cfg.ncells && d[127:32] == '0;
    else ok = mx == w.max && cu == w.cur && d[127:32] == '0;
    msg = $sformatf(
        "%s%s read in cycle %0d: MAX %0d CUR %0d, model %s MAX %0d CUR %0d",
        w.buffer ? "buffer" : $sformatf(
            "queue %0d", w.q
        ),
        w.clr ? " clear" : "",
        w.cycle,
        mx,
        cu,
        (w.buffer && !buf_exact) ? "at least" : "",
        w.max,
        w.cur
    );
    return ok;
  endfunction

  // Checks the answer of the oldest TBL_OBS_HIST read: a snapshot read exactly against the
  // last snapshot; a live read between the events issued before its request and those issued
  // up to the cycle last stepped (after the answer), exactly at quiescence. A clear-read's
  // value leaves the live entry (hist_cleared).
  function bit check_hist(longint unsigned v, output string msg);
    hist_exp_t h;
    longint unsigned hi;
    bit ok;
    if (hist_exp.size() == 0) begin
      msg = "histogram answer without a request seen on the bus";
      return 1'b0;
    end
    h = hist_exp.pop_front();
    if (h.snap) begin
      ok = v == snap_bins[h.q][h.bin];
      msg = $sformatf(
          "queue %0d bin %0d snapshot read: %0d, model %0d (snapshot of cycle %0d)",
          h.q,
          h.bin,
          v,
          snap_bins[h.q][h.bin],
          snap_cycle
      );
      return ok;
    end
    hi = hist_issued[h.q][h.bin] - hist_cleared[h.q][h.bin];
    ok = v >= h.lo && v <= hi;
    msg = $sformatf(
        "queue %0d bin %0d %sread in cycle %0d: %0d, model %0d to %0d",
        h.q,
        h.bin,
        h.clr ? "clear-" : "",
        h.cycle,
        v,
        h.lo,
        hi
    );
    if (h.clr) hist_cleared[h.q][h.bin] += v;
    return ok;
  endfunction

  // The live value of a bin once every dequeue has been counted (quiescence).
  function longint unsigned hist_live(int unsigned q, int unsigned b);
    return hist_issued[q][b] - hist_cleared[q][b];
  endfunction

  // The queues that hold cells now (for tests that read where a read can show an error).
  function void active_queues(output int unsigned qs[$]);
    qs.delete();
    foreach (occ[q]) if (occ[q] != 0) qs.push_back(q);
  endfunction

  // The queues that hold no packet and no pending event (quiescence).
  function bit idle();
    foreach (ql[q]) if (ql[q].size() != 0) return 1'b0;
    return dpend.size() == 0 && hpend.size() == 0 && deq_wait.size() == 0;
  endfunction
endclass : ita_mdl_obs
