// ita_obs_test_bank_base: environment of the tests of all twelve counter banks, the snapshot,
// the histograms and the watermarks (chapter "Observability unit"). It drives, from the
// falling edge of each cycle:
//   * an event on each of the eleven classes of evt_bus_t with a per-class density (per cent
//     of cycles, 100 = every cycle), indices over the class's range or two hot entries, byte
//     counts up to the largest len_t, ingress drops as bulk events of 1 to 127 frames;
//   * a dequeue response (histogram) with its own density, any global queue id, a latency
//     drawn by lat_pick() (around the bin edges by default), and the timestamp i_ts, which
//     counts one per cycle from ts_base (so that latencies wrap modulo 2^32 where wanted);
// and counts each event in the model (ita_obs_bank_model) in the cycle the bank issues it:
// the cycle on i_evt, or 3 cycles after the dequeue response for the histogram bank.
// Table accesses go one at a time (acc()), with checks of a live read against the model's
// window (live()) and of a snapshot read against the snapshot cycle (snap_read()).
class ita_obs_test_bank_base extends ita_obs_test_base;
  localparam int NCLS = 11;  // event classes of evt_bus_t
  localparam int HIST_DELAY = 3;  // dequeue response to histogram event (chapter)
  localparam logic [7:0] TBL_CTRL = 8'h98;
  localparam logic [7:0] TBL_WM = 8'h97;
  localparam logic [7:0] TBL_HIST = 8'h96;
  localparam logic [7:0] CNT_TBL[7] = '{8'h90, 8'h91, 8'h92, 8'h93, 8'h94, 8'h95, 8'h96};

  ita_obs_bank_model bm;
  int unsigned nqueues;
  int unsigned cls_depth[NCLS];  // index range of each class's events

  // Event generator
  bit gen_on = 1'b0;
  int unsigned cdens[NCLS];
  bit chot[NCLS];
  int unsigned chot_idx[NCLS][2];
  int unsigned deq_dens = 0;
  bit deq_hot = 1'b0;  // dequeues from two hot queues
  int unsigned deq_hot_q[2];
  logic [31:0] ts_base = 32'd0;
  int unsigned n_cls_evt[NCLS];
  int unsigned n_deq = 0;
  int unsigned n_bulk_max = 0;  // bulk ingress drop events of 127 frames
  int unsigned n_deq_bin[8];  // dequeues per bin
  int unsigned n_deq_edge = 0;  // dequeues whose latency is an edge or one below it
  int unsigned n_deq_wrap = 0;  // dequeues whose enqueue timestamp is above i_ts

  // Entry of each bank's event in the last 64 cycles (-1: none), for the entries whose event
  // an access may have deferred (the event of its bank in its issue cycle)
  int ring_idx[12][64];
  longint ring_cyc[12][64];
  typedef struct {
    logic [7:0]  tbl;
    int unsigned index;
  } tentry_t;
  tentry_t last_susp[$];  // after live(): the entries of events around the read's issue

  // Table access
  logic [15:0] tag16 = 16'd0;
  int unsigned n_snap_rd = 0;
  int unsigned n_live_rd = 0;

  // Snapshot state of the model: the cycle, the clears done before it, the count and the
  // timestamp (chapter "Observability unit", Snapshot and TBL_OBS_CTRL)
  bit snap_valid = 1'b0;
  longint snap_cyc = -1;
  longint unsigned snap_clr_p[longint];
  longint unsigned snap_clr_b[longint];
  int unsigned snap_count = 0;
  logic [31:0] snap_ts = 32'd0;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    nqueues = nq / nports_all;
    bm = new(nports_all, nqueues);
    cls_depth = '{nports_all, nports_all, nq, nq, nq, 32, 32, nq, nq, 32, 6};
    foreach (cdens[c]) cdens[c] = 0;
    foreach (n_cls_evt[c]) n_cls_evt[c] = 0;
    foreach (n_deq_bin[k]) n_deq_bin[k] = 0;
    foreach (ring_cyc[b, k]) begin
      ring_cyc[b][k] = -1;
      ring_idx[b][k] = -1;
    end
    name = "bank_base";
  endfunction

  function logic [31:0] ts_of(longint cyc);
    return ts_base + 32'(cyc);
  endfunction

  // Bank of class c: the chapter's bank order is the class order of evt_bus_t.
  function int bank_of_cls(int c);
    return c;
  endfunction

  // Density and hot entries of every class at once.
  function void set_all(int unsigned d, int unsigned hot_pct = 30);
    foreach (cdens[c]) begin
      cdens[c] = d;
      chot[c] = ($urandom % 100) < hot_pct;
      chot_idx[c][0] = $urandom % cls_depth[c];
      chot_idx[c][1] = $urandom % cls_depth[c];
    end
    deq_dens = d;
    deq_hot = ($urandom % 100) < hot_pct;
    deq_hot_q[0] = $urandom % nq;
    deq_hot_q[1] = $urandom % nq;
  endfunction

  // Random densities per class (0, 10, 50, 90, 100 per cent).
  function void set_rand();
    set_all(0);
    foreach (cdens[c]) begin
      int unsigned r;
      r = $urandom % 5;
      cdens[c] = (r == 0) ? 0 : (r == 1) ? 10 : (r == 2) ? 50 : (r == 3) ? 90 : 100;
      chot[c] = ($urandom % 3) == 0;
    end
    deq_dens = ($urandom % 2) ? 100 : 50;
  endfunction

  // A latency for a dequeue: an edge, one below or above it, zero, the largest, or any.
  virtual function logic [31:0] lat_pick();
    int e;
    e = $urandom % 7;
    case ($urandom % 8)
      0: return bm.edges[e] - 32'd1;
      1: return bm.edges[e];
      2: return bm.edges[e] + 32'd1;
      3: return 32'd0;
      4: return 32'hFFFF_FFFF;
      5: return $urandom;
      default: return $urandom % (2 * bm.edges[6] + 2);
    endcase
  endfunction

  function int unsigned evt_bytes(int c);
    if ($urandom % 4 == 0) return 16383;
    return $urandom % 16384;
  endfunction

  // The generator: one cycle's events and dequeue, driven after the falling edge.
  task automatic gen();
    forever begin
      evt_bus_t ev;
      deq_rsp_t dq;
      logic [$bits(deq_rsp_t)+31:0] dq_bits;
      cnt_evt_t e[NCLS];
      cnt_bulk_evt_t bk;
      longint c;
      nedge();
      c = vif.cyc;
      vif.ts = ts_of(c);
      for (int k = 0; k < NCLS; k++) begin
        e[k] = '0;
        e[k].idx = 8'($urandom);  // not valid: ignored
        e[k].bytes = len_t'($urandom);
      end
      bk = '0;
      bk.idx = 8'($urandom);
      bk.pkts = 7'($urandom);
      bk.bytes = 21'($urandom);
      for (int k = 0; k < NCLS; k++) begin
        if (gen_on && vif.rst_n && (($urandom % 100) < cdens[k])) begin
          int unsigned idx;
          int unsigned nb;
          int unsigned np;
          idx = chot[k] ? chot_idx[k][$urandom%2] : $urandom % cls_depth[k];
          nb  = evt_bytes(k);
          np  = 1;
          if (k == 5) begin
            // Bulk ingress drop: 1 to 127 frames of up to 16,383 bytes each
            np = ($urandom % 4 == 0) ? 127 : 1 + $urandom % 127;
            nb = (np == 127 && $urandom % 2) ? 127 * 16383 : $urandom % (np * 16383 + 1);
            if (np == 127) n_bulk_max++;
            bk.vld   = 1'b1;
            bk.idx   = 8'(idx);
            bk.pkts  = 7'(np);
            bk.bytes = 21'(nb);
          end else begin
            e[k].vld   = 1'b1;
            e[k].idx   = 8'(idx);
            e[k].bytes = len_t'(nb);
          end
          // Maintenance events carry no bytes in their bank
          bm.count(bank_of_cls(k), idx, np, (k == 10) ? 0 : nb, c);
          n_cls_evt[k]++;
          ring_idx[k][c%64] = idx;
        end else begin
          ring_idx[k][c%64] = -1;
        end
        ring_cyc[k][c%64] = c;
      end
      ev.rx = e[0];
      ev.tx = e[1];
      ev.enq = e[2];
      ev.deq = e[3];
      ev.qdrop = e[4];
      ev.drop_ing = bk;
      ev.drop_core = e[6];
      ev.mc_copy = e[7];
      ev.mc_qdrop = e[8];
      ev.mc_drop = e[9];
      ev.em = e[10];
      vif.evt = ev;
      // Dequeue response
      for (int i = 0; i < $bits(deq_rsp_t); i += 32) dq_bits[i+:32] = $urandom;
      dq = deq_rsp_t'(dq_bits[$bits(deq_rsp_t)-1:0]);
      dq.vld = 1'b0;
      ring_idx[11][(c+HIST_DELAY)%64] = -1;
      ring_cyc[11][(c+HIST_DELAY)%64] = c + HIST_DELAY;
      if (gen_on && vif.rst_n && (($urandom % 100) < deq_dens)) begin
        int unsigned q;
        logic [31:0] lat;
        int bin;
        q = deq_hot ? deq_hot_q[$urandom%2] : $urandom % nq;
        lat = lat_pick();
        dq.vld = 1'b1;
        dq.port = port_t'(q / nqueues);
        dq.queue = queue_t'(q % nqueues);
        dq.pkt.ts_enq = ts_of(c) - lat;
        bin = bm.bin_of(lat);
        bm.count(11, q * 8 + bin, 1, 0, c + HIST_DELAY);
        ring_idx[11][(c+HIST_DELAY)%64] = q * 8 + bin;
        n_deq++;
        n_deq_bin[bin]++;
        for (int k = 0; k < 7; k++) begin
          if (lat == bm.edges[k] || lat == bm.edges[k] - 32'd1) n_deq_edge++;
        end
        if (dq.pkt.ts_enq > ts_of(c)) n_deq_wrap++;
      end
      vif.deq_rsp = dq;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Table access: one request, its answer (or none within lat_limit). c0 the request cycle,
  // c1 the answer cycle. Exactly one answer with the tag is checked.
  // ---------------------------------------------------------------------------------------
  task automatic acc(logic [7:0] tbl, int unsigned index, bit clr, bit wr, logic [127:0] wdata,
                     output ta_rsp_t rsp, output longint c0, output longint c1);
    ta_req_t r;
    bit got;
    tag16      = tag16 + 16'd1;
    r          = '0;
    r.vld      = 1'b1;
    r.tag      = tag16;
    r.wr       = wr;
    r.clr      = clr;
    r.table_id = table_id_e'(tbl);
    r.index    = 20'(index);
    r.wdata    = wdata;
    nedge();
    vif.ta_req = r;
    c0 = vif.cyc;
    nedge();
    vif.ta_req = '0;
    n_acc++;
    got = 1'b0;
    rsp = '0;
    c1  = -1;
    while (!got) begin
      if (vif.ta_rsp.vld && vif.ta_rsp.tag == tag16) begin
        got = 1'b1;
        rsp = vif.ta_rsp;
        c1  = vif.cyc;
      end else begin
        if (vif.ta_rsp.vld) n_old_tag++;
        if (vif.cyc - c0 > lat_limit) break;
        nedge();
      end
    end
    if (!got) begin
      error($sformatf("table %h index %h: no answer in %0d cycles", tbl, index, lat_limit));
      return;
    end
    if (int'(c1 - c0) > int'(max_lat)) max_lat = c1 - c0;
    for (int i = 0; i < 3; i++) begin
      nedge();
      check(!(vif.ta_rsp.vld && vif.ta_rsp.tag == tag16), "a second answer with the same tag");
    end
  endtask

  // A live read of a counter table entry (clear at will), checked against the model: value
  // plus what clears took out lies in the window of the totals between the request and the
  // answer, packets and bytes of one cycle of it; bytes zero where the table has none.
  task automatic live(logic [7:0] tbl, int unsigned index, bit clr);
    ta_rsp_t a;
    longint c0;
    longint c1;
    longint unsigned vp;
    longint unsigned vb;
    longint unsigned lp;
    longint unsigned lb;
    longint unsigned hp;
    longint unsigned hb;
    int b0;
    int b1;
    int idx;
    bit nob;
    acc(tbl, index, clr, 1'b0, '0, a, c0, c1);
    if (c1 < 0) return;
    n_live_rd++;
    check(!a.err, $sformatf("live read of table %h index %h answered with err", tbl, index));
    vp = a.rdata[63:0] + bm.cleared_p(tbl, index);
    vb = a.rdata[127:64] + bm.cleared_b(tbl, index);
    bm.table_total(tbl, index, c0, lp, lb);
    bm.table_total(tbl, index, c1, hp, hb);
    check((vp - lp) <= (hp - lp) && (vb - lb) <= (hb - lb), $sformatf(
          {
            "live read of table %h index %h: %0d packets %0d bytes (+%0d/%0d cleared), ",
            "model %0d..%0d / %0d..%0d"
          },
          tbl,
          index,
          a.rdata[63:0],
          a.rdata[127:64],
          bm.cleared_p(
              tbl, index
          ),
          bm.cleared_b(
              tbl, index
          ),
          lp,
          hp,
          lb,
          hb
          ));
    if (bm.banks_of(tbl, index, b0, b1, idx, nob)) begin
      if (nob) check(a.rdata[127:64] == 0, $sformatf("table %h: bytes not zero", tbl));
      if (lp != hp || lb != hb) begin
        longint cs[$];
        bit found;
        cs.push_back(c0);
        bm.changes(b0, idx, c0, c1, cs);
        if (b1 >= 0) bm.changes(b1, idx, c0, c1, cs);
        found = 1'b0;
        foreach (cs[k]) begin
          longint unsigned p;
          longint unsigned b;
          bm.table_total(tbl, index, cs[k], p, b);
          if (p == vp && b == vb) found = 1'b1;
        end
        check(found, $sformatf(
              "live read of table %h index %h: not the entry's total at one cycle", tbl, index));
      end
    end
    if (clr) bm.clear(tbl, index, a.rdata[63:0], a.rdata[127:64]);
    suspects(tbl, index, c1);
  endtask

  // The table entry of bank b's entry idx.
  function tentry_t entry_of(int b, int idx);
    tentry_t t;
    case (b)
      0, 1: begin
        t.tbl   = 8'h90;
        t.index = b * 16 + idx;
      end
      2, 3, 4: begin
        t.tbl   = 8'h91;
        t.index = (b - 2) * 128 + idx;
      end
      5, 6: begin
        t.tbl   = 8'h92;
        t.index = idx;
      end
      7, 8: begin
        t.tbl   = 8'h93;
        t.index = (b - 7) * 128 + idx;
      end
      9: begin
        t.tbl   = 8'h94;
        t.index = idx;
      end
      10: begin
        t.tbl   = 8'h95;
        t.index = idx;
      end
      default: begin
        t.tbl   = 8'h96;
        t.index = idx;
      end
    endcase
    return t;
  endfunction

  // The entries of the events of the read's banks in the cycles around its issue (answer
  // minus 7, chapter "Observability unit", Pipeline and latency): under load the read may
  // have claimed that cycle and deferred its event.
  function void suspects(logic [7:0] tbl, int unsigned index, longint c1);
    int b0;
    int b1;
    int idx;
    bit nob;
    last_susp.delete();
    if (!bm.banks_of(tbl, index, b0, b1, idx, nob)) return;
    for (longint c = c1 - 10; c <= c1 - 4; c++) begin
      if (ring_cyc[b0][c%64] == c && ring_idx[b0][c%64] >= 0)
        last_susp.push_back(entry_of(b0, ring_idx[b0][c%64]));
      if (b1 >= 0 && ring_cyc[b1][c%64] == c && ring_idx[b1][c%64] >= 0)
        last_susp.push_back(entry_of(b1, ring_idx[b1][c%64]));
    end
  endfunction

  // An exact read with no event in flight: value plus clears equals the model's total now.
  task automatic exact(logic [7:0] tbl, int unsigned index, bit clr);
    ta_rsp_t a;
    longint c0;
    longint c1;
    longint unsigned p;
    longint unsigned b;
    acc(tbl, index, clr, 1'b0, '0, a, c0, c1);
    if (c1 < 0) return;
    n_live_rd++;
    bm.table_total(tbl, index, c1, p, b);
    check(!a.err && a.rdata[63:0] + bm.cleared_p(tbl, index) == p && a.rdata[127:64] + bm.cleared_b(
          tbl, index) == b, $sformatf(
          {
            "read of table %h index %h: err %0b, %0d packets %0d bytes (+%0d/%0d cleared), ",
            "model %0d / %0d"
          },
          tbl,
          index,
          a.err,
          a.rdata[63:0],
          a.rdata[127:64],
          bm.cleared_p(
              tbl, index
          ),
          bm.cleared_b(
              tbl, index
          ),
          p,
          b
          ));
    if (clr) bm.clear(tbl, index, a.rdata[63:0], a.rdata[127:64]);
  endtask

  // A snapshot read (index bit SNAP): exactly the entry's total at the snapshot cycle less
  // the clears done before the snapshot; zero before the first snapshot after reset.
  task automatic snap_read(logic [7:0] tbl, int unsigned index);
    ta_rsp_t a;
    longint c0;
    longint c1;
    longint unsigned p;
    longint unsigned b;
    longint k;
    p = 0;
    b = 0;
    acc(tbl, index | (1 << 16), 1'b0, 1'b0, '0, a, c0, c1);
    if (c1 < 0) return;
    n_snap_rd++;
    if (snap_valid) begin
      bm.table_total(tbl, index, snap_cyc, p, b);
      k = bm.key(tbl, index);
      if (snap_clr_p.exists(k)) p -= snap_clr_p[k];
      if (snap_clr_b.exists(k)) b -= snap_clr_b[k];
    end
    check(!a.err && a.rdata[63:0] == p && a.rdata[127:64] == b, $sformatf(
          {
            "snapshot read of table %h index %h: err %0b, %0d packets %0d bytes, ",
            "model %0d / %0d at cycle %0d"
          },
          tbl,
          index,
          a.err,
          a.rdata[63:0],
          a.rdata[127:64],
          p,
          b,
          snap_cyc
          ));
  endtask

  // The model's side of a snapshot taken in cycle s.
  function void snap_taken(longint s);
    snap_valid = 1'b1;
    snap_cyc   = s;
    snap_clr_p = bm.clr_p;
    snap_clr_b = bm.clr_b;
    snap_count = (snap_count + 1) % 256;
    snap_ts    = ts_of(s);
  endfunction

  // Snapshot request by a write of TBL_OBS_CTRL entry 0: the snapshot cycle is the cycle
  // after the request pulse. The answer shows COPY_BUSY 1 and the previous COUNT and TS.
  task automatic snap_by_write();
    ta_rsp_t a;
    longint c0;
    longint c1;
    int unsigned cnt0;
    logic [31:0] ts0;
    cnt0 = snap_count;
    ts0  = snap_ts;
    acc(TBL_CTRL, 0, 1'b0, 1'b1, {$urandom, $urandom, $urandom, $urandom}, a, c0, c1);
    if (c1 < 0) return;
    snap_taken(c0 + 1);
    check(!a.err && c1 - c0 == 2, $sformatf(
          "snapshot write: err %0b, answer in cycle %0d, not 2", a.err, c1 - c0));
    check(a.rdata[0] == 1'b1 && a.rdata[15:8] == 8'(cnt0) && a.rdata[63:32] == ts0, $sformatf(
          "snapshot write answer: COPY_BUSY %0b COUNT %0d TS %h, expected 1, %0d, %h",
          a.rdata[0],
          a.rdata[15:8],
          a.rdata[63:32],
          cnt0,
          ts0
          ));
  endtask

  // Snapshot request by a pulse on i_snap_req in the next cycle: the snapshot cycle is the
  // cycle after the pulse.
  task automatic snap_by_pulse();
    nedge();
    vif.snap_req = 1'b1;
    snap_taken(vif.cyc + 1);
    nedge();
    vif.snap_req = 1'b0;
  endtask

  // TBL_OBS_CTRL entry 0 read: COUNT and TS of the last snapshot; COPY_BUSY as expected
  // (-1: not checked).
  task automatic ctrl_check(int busy);
    ta_rsp_t a;
    longint  c0;
    longint  c1;
    acc(TBL_CTRL, 0, 1'($urandom), 1'b0, '0, a, c0, c1);
    if (c1 < 0) return;
    check(!a.err && c1 - c0 == 2, $sformatf(
          "TBL_OBS_CTRL read: err %0b, answer in cycle %0d, not 2", a.err, c1 - c0));
    check(a.rdata[15:8] == 8'(snap_count) && a.rdata[63:32] == snap_ts, $sformatf(
          "TBL_OBS_CTRL entry 0: COUNT %0d TS %h, model %0d %h",
          a.rdata[15:8],
          a.rdata[63:32],
          snap_count,
          snap_ts
          ));
    if (busy >= 0)
      check(a.rdata[0] == 1'(busy), $sformatf(
            "TBL_OBS_CTRL entry 0: COPY_BUSY %0b, expected %0d", a.rdata[0], busy));
  endtask

  // A random valid index of counter table t (0 to 6: 0x90 to 0x96).
  function int unsigned cnt_index(int t);
    case (t)
      0: return {($urandom % 2), 4'($urandom % nports_all)};
      1: return {2'($urandom % 3), 7'($urandom % nq)};
      2, 4: return $urandom % 32;
      3: return {2'($urandom % 2), 7'($urandom % nq)};
      5: return $urandom % 8;
      default: return (($urandom % nq) << 3) | ($urandom % 8);
    endcase
  endfunction

  // Every valid index of counter table t.
  function void all_index(int t, ref int unsigned ix[$]);
    ix.delete();
    case (t)
      0: for (int d = 0; d < 2; d++) for (int p = 0; p < nports_all; p++) ix.push_back(d * 16 + p);
      1: for (int k = 0; k < 3; k++) for (int q = 0; q < nq; q++) ix.push_back(k * 128 + q);
      2, 4: for (int i = 0; i < 32; i++) ix.push_back(i);
      3: for (int k = 0; k < 2; k++) for (int q = 0; q < nq; q++) ix.push_back(k * 128 + q);
      5: for (int i = 0; i < 8; i++) ix.push_back(i);
      default: for (int i = 0; i < nq * 8; i++) ix.push_back(i);
    endcase
  endfunction

  // Reset of the unit in the middle of a test: events stop first (histogram events in
  // flight are counted before the reset), the model restarts from zero.
  task automatic unit_reset();
    gen_on = 1'b0;
    repeat (10) nedge();
    vif.rst_n = 1'b0;
    repeat (5) nedge();
    vif.rst_n = 1'b1;
    bm.zero();
    snap_valid = 1'b0;
    snap_cyc   = -1;
    snap_clr_p.delete();
    snap_clr_b.delete();
    snap_count = 0;
    snap_ts    = 32'd0;
  endtask

  virtual task run();
    fork
      gen();
    join_none
    body();
  endtask

  virtual function bit passed();
    string s;
    s = "";
    foreach (n_cls_evt[c]) s = {s, $sformatf(" %0d", n_cls_evt[c])};
    $display("%s: events per class:%s; %0d dequeues, %0d bulk drops of 127", name, s, n_deq,
             n_bulk_max);
    s = "";
    foreach (n_deq_bin[k]) s = {s, $sformatf(" %0d", n_deq_bin[k])};
    $display("%s: dequeues per bin:%s; %0d on an edge or one below, %0d wrapped", name, s,
             n_deq_edge, n_deq_wrap);
    $display("%s: %0d accesses, %0d live and %0d snapshot reads, %0d old-tag answers, longest %0d",
             name, n_acc, n_live_rd, n_snap_rd, n_old_tag, max_lat);
    $display("%s: %0d checks, %0d errors", name, checks, errors);
    return errors == 0 && checks > 0;
  endfunction
endclass : ita_obs_test_bank_base
