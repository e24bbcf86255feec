// ita_mdl_switch: transaction-level reference model of the whole Itasca-ESW pipeline.
//
// predict() takes one frame as offered at a MAC port (or the CPU inject port) and returns
// what the switch must do with it: the aggregator's checks (receive disabled, the inject
// header of an injected frame, runt, oversize truncation, MAC error mark), the parse, the
// action resolution, the buffer manager's decision at the frame's end (error marks abort the
// frame before the descriptor's action),
// the queue, the transmit-enable check of the dispatcher and the bytes that leave (the trap
// header in front of a frame to the CPU port). The counters of every delivered or dropped
// frame are added by account() once the scoreboard knows the frame's fate; drops whose timing
// the model cannot know (ingress overflow, admission, buffer exhaustion, no descriptor) are
// marked may_lose and reconciled with the switch's drop counters by the scoreboard.
class ita_mdl_switch;
  ita_mdl_cfg      cfg;
  ita_mdl_tables   tbl;
  ita_mdl_resolver rsv;
  ita_mdl_counters cnt;
  // Drops the model cannot time are possible in this run (random back-pressure, bursts).
  bit              lossy;

  function new(ita_cfg_pkg::cfg_t c);
    cfg   = new(c);
    tbl   = new(cfg);
    rsv   = new(cfg, tbl);
    cnt   = new(cfg);
    lossy = 1'b1;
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
      // Inject header, decoded and checked by the aggregator, and stripped
      f.inject_header(h);
      f.inj_mode  = ita_pkg::inject_mode_e'(h[0][1:0]);
      f.inj_port  = h[2];
      f.inj_queue = h[3];
      f.trace     = h[1][0];
      f.trace_id  = {h[4], h[5]};
      if (!(h[0] inside {8'd1, 8'd2}) || (h[0] == 8'd1 && h[2] >= cfg.nports) ||
          (h[0] == 8'd2 && (h[2] > cfg.cpu_port || h[3] >= cfg.nqueues)))
        return ing_drop(x, ita_pkg::DROP_INJECT_HEADER);
      if (h[0] == 8'd1) f.inj_queue = 0;
    end else if (!tbl.rx_en[f.src_port]) begin
      return ing_drop(x, ita_pkg::DROP_RX_DISABLED);
    end
    if (len < ita_cfg_pkg::MIN_FRAME) return ing_drop(x, ita_pkg::DROP_RUNT);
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
    if (x.desc.action == ita_pkg::ACT_GROUP) return core_drop(x, ita_pkg::DROP_EMPTY_GROUP);
    x.dst_port = x.desc.dst_port;
    x.dst_queue = x.desc.dst_queue;
    x.qid = cfg.qid(x.dst_port, x.dst_queue);
    // Dispatcher
    if (!tbl.tx_en[x.dst_port]) begin
      x.reason = ita_pkg::DROP_TX_DISABLED;
      x.drop_class = ita_mdl_expect::DCLS_CORE;
      return x;
    end
    build_egress(x);
    return x;
  endfunction

  // The prediction for the MAC table as the frame's lookups see it when their view is cycle c
  // (every logged MAC write executed at or before c, see ita_mdl_tables).
  function ita_mdl_expect predict_at(ita_frame f, longint unsigned c);
    ita_mdl_expect x;
    tbl.view_en    = 1'b1;
    tbl.view_cycle = c;
    x              = predict(f);
    tbl.view_en    = 1'b0;
    return x;
  endfunction

  local function ita_mdl_expect ing_drop(ita_mdl_expect x, ita_pkg::drop_reason_e r);
    x.reason = r;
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

  // Egress bytes: the frame unchanged (bridged), with the trap header in front for the CPU
  // port. Bytes 8-11 of the trap header (the ingress timestamp) are not predicted.
  function void build_egress(ita_mdl_expect x);
    x.exp_data.delete();
    x.cmp_skip.delete();
    if (x.desc.rw.trap_hdr) begin
      byte unsigned h[16];
      foreach (h[i]) h[i] = 8'd0;
      h[0] = 8'(x.desc.trap_reason);
      h[1] = 8'(x.desc.src_port);
      h[2] = 8'(x.rx_len >> 8);
      h[3] = 8'(x.rx_len);
      h[4] = 8'(x.frm.trace_id >> 8);
      h[5] = 8'(x.frm.trace_id);
      h[6] = 8'(int'(x.desc.drop_reason) >> 8);
      h[7] = 8'(x.desc.drop_reason);
      foreach (h[i]) begin
        x.exp_data.push_back(h[i]);
        x.cmp_skip.push_back(i >= 8 && i < 12);
      end
    end
    for (int unsigned i = 0; i < x.rx_len; i++) begin
      x.exp_data.push_back(x.frm.data[i]);
      x.cmp_skip.push_back(1'b0);
    end
  endfunction

  // Adds the counts of a frame whose fate is known. A lost frame (an untimed drop took it)
  // is counted as received here; the scoreboard reconciles the difference with the switch's
  // ingress overflow count.
  function void account(ita_mdl_expect x);
    if (x.rx_counted) cnt.add_rx(x.frm.src_port, x.rx_len);
    if (x.state == ita_mdl_expect::ST_LOST) return;
    if (x.reason != ita_pkg::DROP_NONE) begin
      cnt.add_drop(x.reason,
                   x.drop_class == ita_mdl_expect::DCLS_ING ? x.frm.data.size() : x.rx_len);
      if (x.reason == ita_pkg::DROP_TX_DISABLED) begin
        cnt.add_enq(x.qid, x.rx_len);
        cnt.add_deq(x.qid, x.rx_len);
      end
      return;
    end
    if (x.state == ita_mdl_expect::ST_RECEIVED) begin
      cnt.add_enq(x.qid, x.rx_len);
      cnt.add_deq(x.qid, x.rx_len);
      cnt.add_tx(x.dst_port, x.exp_data.size());
    end
  endfunction
endclass : ita_mdl_switch
