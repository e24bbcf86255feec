// ita_mdl_switch: transaction-level reference model of the whole Itasca-ESW pipeline.
//
// predict() takes one frame as offered at a MAC port (or the CPU inject port) and returns
// what the switch must do with it: the aggregator's checks (receive disabled or init not yet
// done, the inject header of an injected frame, runt, oversize truncation, MAC error mark),
// the parse, the action resolution, the buffer manager's decision at the frame's end (error
// marks abort the frame before the descriptor's action), the queue, the transmit-enable check
// of the dispatcher and the bytes that leave (the trap header in front of a frame to the CPU
// port). The counters of every delivered or dropped frame are added by account() once the
// scoreboard knows the frame's fate; drops whose timing the model cannot know (ingress
// overflow, admission, buffer exhaustion, no descriptor) are marked may_lose and reconciled
// with the switch's drop counters by the scoreboard.
class ita_mdl_switch;
  ita_mdl_cfg        cfg;
  ita_mdl_tables     tbl;
  ita_mdl_resolver   rsv;
  ita_mdl_counters   cnt;
  ita_mdl_replicator rep;
  ita_mdl_editor     ped;
  ita_mdl_learn      learn;
  ita_mdl_trace      trc;  // the packet tracer's records of traced frames
  // The view of a deferred prediction is this many cycles after its lookups (the exact-match
  // chapter: a lookup sees the writes executed up to two cycles after it is presented).
  localparam longint unsigned VIEW_AFTER_LKP = 2;
  // A frame with an error mark is dropped at its end by the buffer manager, but its lookups
  // were made: its source lookup makes a learn event all the same (the exact-match chapter
  // learns from every lookup with learning enabled).
  bit learn_errored;
  // Drops the model cannot time are possible in this run (random back-pressure, bursts).
  bit lossy;
  // The init sweeps are done (STATUS.INIT_DONE) when the frames predicted now take their first
  // beat; 0 for frames that arrive before it: the aggregator drops every MAC frame then as
  // DROP_RX_DISABLED (ingress chapter, frame checks; integration chapter, "Resets").
  bit init_done;
  localparam int unsigned INJ_BEAT_B = 8;  // bytes of one inject-stream beat

  function new(ita_cfg_pkg::cfg_t c);
    cfg = new(c);
    tbl = new(cfg);
    rsv = new(cfg, tbl);
    cnt = new(cfg);
    rep = new(cfg, tbl);
    ped = new(cfg, tbl);
    learn = new(cfg, tbl);
    trc = new(cfg, tbl);
    learn_errored = 1'b1;
    lossy = 1'b1;
    init_done = 1'b1;
  endfunction

  // The metadata the aggregator attaches to the frame's first word.
  function ita_pkg::sop_meta_t meta_of(ita_frame f, int unsigned len);
    ita_pkg::sop_meta_t m;
    m = '0;
    m.src_port = 4'(f.src_port);
    m.len = 14'(len);
    m.inj_mode = f.inj_mode;
    m.inj_port = 4'(f.inj_port);
    m.inj_queue = 3'(f.inj_queue);
    m.trace = f.trace;
    m.trace_id = 16'(f.trace_id);
    return m;
  endfunction

  function ita_mdl_expect predict(ita_frame f);
    ita_mdl_expect x;
    ita_pkg::sop_meta_t meta;
    int unsigned len;
    bit trunc;
    byte unsigned h[16];
    x   = new(f);
    len = f.data.size();
    // Aggregator
    if (f.src_port == cfg.cpu_port) begin
      int unsigned sl;
      int unsigned pay;
      // Inject header, decoded and checked by the aggregator, and stripped. The frame's reason
      // is the one found at its first beat: an invalid header, or a frame that ends on the
      // header's first beat, is DROP_INJECT_HEADER; one that ends on the header's second beat
      // has no payload and is a runt. The bytes counted are those after the header.
      sl  = f.inj_stream_len();
      pay = (sl > ita_frame::INJ_HDR_B) ? sl - ita_frame::INJ_HDR_B : 0;
      f.inject_header(h);
      f.inj_mode  = ita_pkg::inject_mode_e'(h[0][1:0]);
      f.inj_port  = h[2];
      f.inj_queue = h[3];
      f.trace     = h[1][0];
      f.trace_id  = {h[4], h[5]};
      if (sl <= INJ_BEAT_B || !(h[0] inside {8'd1, 8'd2}) ||
          (h[0] == 8'd1 && h[2] >= cfg.nports) ||
          (h[0] == 8'd2 && (h[2] > cfg.cpu_port || h[3] >= cfg.nqueues)))
        return ing_drop(x, ita_pkg::DROP_INJECT_HEADER, pay);
      if (h[0] == 8'd1) f.inj_queue = 0;
      // A cut stream is modelled only short of a whole frame (its copies would need the bytes)
      if (pay != len && pay >= ita_cfg_pkg::MIN_FRAME)
        $fatal(1, "ita_mdl_switch: inject frame cut to %0d payload bytes, not a runt", pay);
      len = pay;
    end else if (!tbl.rx_en[f.src_port] || !init_done) begin
      return ing_drop(x, ita_pkg::DROP_RX_DISABLED, len);
    end
    if (len < ita_cfg_pkg::MIN_FRAME) return ing_drop(x, ita_pkg::DROP_RUNT, len);
    trunc = len > tbl.max_len[f.src_port];
    if (trunc) len = tbl.max_len[f.src_port];
    x.rx_counted = 1'b1;
    x.rx_len = len;
    x.may_lose = lossy;
    // Parser and resolver see the (truncated) frame.
    begin
      byte unsigned d[$];
      d = f.data[0:len-1];
      x.pr = ita_mdl_parser::parse(d);
    end
    x.parsed = 1'b1;
    meta = meta_of(f, len);
    x.pr.meta = meta;
    x.desc = rsv.resolve(x.pr, meta);
    x.rsv_row = rsv.row;
    // Buffer manager: error marks first, then the descriptor's action
    if (trunc) return core_drop(x, ita_pkg::DROP_OVERSIZE);
    if (f.mac_err) return core_drop(x, ita_pkg::DROP_MAC_ERROR);
    if (x.desc.action == ita_pkg::ACT_DROP) return core_drop(x, x.desc.drop_reason);
    make_copies(x);
    return x;
  endfunction

  // The prediction for the MAC table as the frame's lookups see it when their view is cycle c
  // (every logged MAC write executed at or before c, see ita_mdl_tables).
  // Where a table write of uncertain cycle (a learn insert, an age-out, a route commit) may or
  // may not be seen, the frame is predicted either way: the prediction for every such write
  // seen, with alt the one for none seen (ita_mdl_expect). Learning: the frame's learn event
  // and its source hit are taken into the learn model here (predictions are made in lookup
  // order), once.
  function ita_mdl_expect predict_at(ita_frame f, longint unsigned c);
    ita_mdl_expect x;
    ita_mdl_expect y;
    learn.age(c);
    tbl.view_en        = 1'b1;
    tbl.view_cycle     = c;
    tbl.view_pick      = 1'b0;
    tbl.view_uncertain = 1'b0;
    x                  = predict(f);
    if (x.parsed && rsv.sa_lkp) begin
      bit [59:0] k;
      k = ita_mdl_tables::mac_key(rsv.vid_seen, x.pr.mac_sa);
      if (rsv.sa_hit && rsv.learn) learn.hit(k, c - VIEW_AFTER_LKP);
      if (learn.is_event(rsv.learn, x.pr.mac_sa, rsv.sa_hit, rsv.sa_e, x.desc.src_port)) begin
        x.learn_evt = 1'b1;
        if (!(x.reason inside {ita_pkg::DROP_OVERSIZE, ita_pkg::DROP_MAC_ERROR}) || learn_errored)
          learn.event_(rsv.vid_seen, x.pr.mac_sa, x.desc.src_port, c - VIEW_AFTER_LKP);
      end
    end
    if (tbl.view_uncertain) begin
      tbl.view_pick = 1'b1;
      y = predict(f);
      if (!same_fate(x, y)) x.alt = y;
    end
    tbl.view_en   = 1'b0;
    tbl.view_pick = 1'b0;
    return x;
  endfunction

  // Two predictions of a frame with the same fate: the same drop, or the same copies.
  static function bit same_fate(ita_mdl_expect a, ita_mdl_expect b);
    if (a.reason != b.reason || a.copies.size() != b.copies.size()) return 1'b0;
    foreach (a.copies[i]) begin
      string m;
      if (a.copies[i].port != b.copies[i].port || a.copies[i].queue != b.copies[i].queue ||
          a.copies[i].reason != b.copies[i].reason || a.copies[i].mc != b.copies[i].mc)
        return 1'b0;
      if (a.copies[i].exp_data != b.copies[i].exp_data) return 1'b0;
    end
    return 1'b1;
  endfunction

  local function ita_mdl_expect ing_drop(ita_mdl_expect x, ita_pkg::drop_reason_e r,
                                         int unsigned nbytes);
    x.reason = r;
    x.ing_bytes = nbytes;
    x.drop_class = ita_mdl_expect::DCLS_ING;
    x.may_lose = 1'b0;
    return x;
  endfunction

  local function ita_mdl_expect core_drop(ita_mdl_expect x, ita_pkg::drop_reason_e r);
    x.reason = r;
    x.drop_class = ita_mdl_expect::DCLS_CORE;
    // A frame dropped for its own reason can still be lost earlier to an ingress overflow;
    // the scoreboard counts it by the counter reconciliation then.
    return x;
  endfunction

  // The copies of a forwarded frame: the unicast destination, or one copy per entry of the
  // group's replication list (ita_mdl_replicator), then the mirror copy and the copy to the
  // CPU port (the multicast replicator chapter's copy table); a replicated frame none of whose
  // candidates is a copy request is counted once by the replicator (DROP_EMPTY_GROUP); the
  // transmit-enable check of the dispatcher per copy; the egress bytes of each copy.
  function void make_copies(ita_mdl_expect x);
    ita_mdl_copy c;
    x.replicated = (x.desc.action == ita_pkg::ACT_GROUP) || x.desc.mirror || x.desc.copy_cpu;
    if (x.desc.action == ita_pkg::ACT_FORWARD) begin
      c = x.add_copy(
          ita_mdl_copy::CK_UNICAST,
          x.desc.dst_port,
          x.desc.dst_queue,
          cfg.qid(
              x.desc.dst_port, x.desc.dst_queue)
      );
      c.mc = x.replicated;
      c.rw = x.desc.rw;
      c.trap_reason = (x.desc.trap_reason == ita_pkg::TRAP_COPY) ? ita_pkg::TRAP_NONE :
          x.desc.trap_reason;
      c.drop_reason = x.desc.drop_reason;
    end else begin
      rep.group_copies(x);
    end
    if (x.desc.mirror) begin
      c = x.add_copy(
          ita_mdl_copy::CK_MIRROR,
          x.desc.mir_port,
          x.desc.mir_queue,
          cfg.qid(
              x.desc.mir_port, x.desc.mir_queue)
      );
      c.mc = 1'b1;
      c.rw = '0;
      c.rw.trap_hdr = (int'(x.desc.mir_port) == cfg.cpu_port);
    end
    if (x.desc.copy_cpu) begin
      c = x.add_copy(
          ita_mdl_copy::CK_CPU,
          cfg.cpu_port,
          x.desc.dst_queue,
          cfg.qid(
              cfg.cpu_port, x.desc.dst_queue)
      );
      c.mc = 1'b1;
      c.rw = '0;
      c.rw.trap_hdr = 1'b1;
      c.trap_reason = x.desc.trap_reason;
    end
    if (x.copies.size() == 0) begin
      x.reason = ita_pkg::DROP_EMPTY_GROUP;
      x.drop_class = ita_mdl_expect::DCLS_MC;
      return;
    end
    foreach (x.copies[i]) begin
      c = x.copies[i];
      c.may_lose = x.may_lose;
      // Dispatcher: transmit disabled drops the copy after its dequeue (the CPU port is
      // always enabled).
      if (c.port != cfg.cpu_port && !tbl.tx_en[c.port]) c.reason = ita_pkg::DROP_TX_DISABLED;
      ped.egress_bytes(x, c);
    end
  endfunction

  // Adds the counts of a frame whose fate is known. A lost frame (an untimed drop took it
  // whole) is counted as received here; the scoreboard reconciles the difference with the
  // switch's ingress overflow count. Copies count one by one: enqueue and dequeue at their
  // queue (a replicated copy also as a copy enqueued by the replicator), transmit at their
  // port (a copy dropped at the dispatcher: its drop reason).
  function void account(ita_mdl_expect x);
    if (x.rx_counted) cnt.add_rx(x.frm.src_port, x.rx_len);
    if (x.state == ita_mdl_expect::ST_LOST) begin
      account_lost(x.chosen == 1 ? x.alt : x);
      return;
    end
    if (x.reason != ita_pkg::DROP_NONE) begin
      if (x.drop_class == ita_mdl_expect::DCLS_MC) cnt.add_mc_drop(x.reason, x.rx_len);
      else
        cnt.add_drop(x.reason, x.drop_class == ita_mdl_expect::DCLS_ING ? x.ing_bytes : x.rx_len);
      return;
    end
    account_copies(x.chosen == 1 ? x.alt : x);
  endfunction

  // A replicated frame lost whole was dropped before the replicator (no copy enqueued) or copy
  // by copy at admission; in the second case its copies predicted dropped at the dispatcher
  // may have been enqueued and dropped there (cnt.enq_plus, cnt.txd_plus).
  local function void account_lost(ita_mdl_expect y);
    if (!y.replicated) return;
    foreach (y.copies[i]) begin
      ita_mdl_copy c;
      c = y.copies[i];
      if (c.state != ita_mdl_copy::CS_DROPPED || c.reason != ita_pkg::DROP_TX_DISABLED) continue;
      cnt.enq_plus[c.qid].pkts += 1;
      cnt.enq_plus[c.qid].bytes += y.rx_len;
      cnt.txd_plus.pkts += 1;
      cnt.txd_plus.bytes += y.rx_len;
    end
  endfunction

  local function void account_copies(ita_mdl_expect y);
    foreach (y.copies[i]) begin
      ita_mdl_copy c;
      c = y.copies[i];
      if (!(c.state inside {ita_mdl_copy::CS_DROPPED, ita_mdl_copy::CS_RECEIVED})) continue;
      cnt.add_enq(c.qid, y.rx_len);
      cnt.add_deq(c.qid, y.rx_len);
      if (c.mc) cnt.add_mc_copy(c.qid, y.rx_len);
      if (c.state == ita_mdl_copy::CS_DROPPED) begin
        cnt.add_drop(c.reason, y.rx_len);
        if (c.may_lose) begin
          cnt.enq_opt[c.qid].pkts += 1;
          cnt.enq_opt[c.qid].bytes += y.rx_len;
        end
      end else cnt.add_tx(c.port, c.exp_data.size());
    end
  endfunction
endclass : ita_mdl_switch
