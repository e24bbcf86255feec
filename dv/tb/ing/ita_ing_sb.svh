// ita_ing_sb: scoreboard of the aggregator testbench. Per source (MAC ports, then the CPU
// port) the frames expected on the core bus in order, byte-exact with their metadata and end
// marks; the drops expected per reason (count and bytes); the receive events per source.
// A frame marked may_drop may be lost to an ingress overflow (or to a reset); the frames lost
// that way are counted and, where the test says so, expected as overflow drop events.
class ita_ing_sb;
  int unsigned nsrc;
  int unsigned nports;
  ita_frame exp_q[MAX_PORTS+1][$];  // per source
  bit may_drop_q[MAX_PORTS+1][$];  // per source: may be lost to an overflow
  ita_frame sent_q[MAX_PORTS+1][$];  // per source: the frame as sent (its t_last), or null
  int unsigned exp_drop[64];  // expected drop events per reason
  longint exp_drop_bytes[64];
  int unsigned got_drop[64];
  longint got_drop_bytes[64];
  int unsigned lost = 0;  // frames that may drop and did not come out
  longint lost_bytes = 0;
  int unsigned lost_src[MAX_PORTS+1];
  int unsigned skipped_src[MAX_PORTS+1];  // lost frames followed by a frame that came out
  int unsigned got_rx[MAX_PORTS+1];
  longint got_rx_bytes[MAX_PORTS+1];
  int unsigned exp_rx[MAX_PORTS+1];
  longint exp_rx_bytes[MAX_PORTS+1];
  int unsigned n_frames = 0;
  int unsigned n_err_frames = 0;  // frames that came out marked in error
  int unsigned n_aborted = 0;  // frames that came out cut by a source reset
  int unsigned n_aborted_fill = 0;  // ... with filler rows (bytes not the frame's)
  int unsigned nbytes = 0;  // bytes of a core word (a FIFO row)
  int unsigned errors = 0;
  bit tolerate_aborted = 0;  // a frame that may drop may instead come out cut, marked err

  function new(int unsigned nports);
    this.nports = nports;
    nsrc = nports + 1;
    foreach (exp_drop[i]) begin
      exp_drop[i] = 0;
      got_drop[i] = 0;
      exp_drop_bytes[i] = 0;
      got_drop_bytes[i] = 0;
    end
    foreach (got_rx[i]) begin
      got_rx[i] = 0;
      got_rx_bytes[i] = 0;
      exp_rx[i] = 0;
      exp_rx_bytes[i] = 0;
      lost_src[i] = 0;
      skipped_src[i] = 0;
    end
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR: ing sb: %s", msg);
  endfunction

  function void expect_frame(int unsigned src, ita_frame f, bit may_drop = 0,
                             ita_frame sent = null);
    exp_q[src].push_back(f);
    may_drop_q[src].push_back(may_drop);
    sent_q[src].push_back(sent);
  endfunction

  // A drop event of reason r for a frame of which `bytes` were received.
  function void expect_drop(drop_reason_e r, int unsigned bytes);
    exp_drop[r]++;
    exp_drop_bytes[r] += (bytes > 16383) ? 16383 : bytes;
  endfunction

  local function string meta_diff(sop_meta_t g, sop_meta_t e);
    string m = "";
    if (g.src_port !== e.src_port)
      m = {m, $sformatf(" src_port=%0d/exp %0d", g.src_port, e.src_port)};
    if (g.len !== e.len) m = {m, $sformatf(" len=%0d/exp %0d", g.len, e.len)};
    if (g.inj_mode !== e.inj_mode)
      m = {m, $sformatf(" inj_mode=%0d/exp %0d", g.inj_mode, e.inj_mode)};
    if (g.inj_port !== e.inj_port)
      m = {m, $sformatf(" inj_port=%0d/exp %0d", g.inj_port, e.inj_port)};
    if (g.inj_queue !== e.inj_queue)
      m = {m, $sformatf(" inj_queue=%0d/exp %0d", g.inj_queue, e.inj_queue)};
    if (g.trace !== e.trace) m = {m, $sformatf(" trace=%0d/exp %0d", g.trace, e.trace)};
    if (g.trace_id !== e.trace_id) begin
      m = {m, $sformatf(" trace_id=%h/exp %h", g.trace_id, e.trace_id)};
    end
    return m;
  endfunction

  // A frame observed on the core bus (t_first: cycle its start word was taken). The timestamp
  // is taken when the frame's first row enters the packer: not after the start word is taken,
  // and not before the frame is complete at its source (store and forward).
  function void frame_out(ita_frame g);
    int unsigned src;
    ita_frame    e;
    ita_frame    sent;
    string       msg;
    longint      ts_min;
    bit          may;
    n_frames++;
    if (g.mac_err || g.err_trunc) n_err_frames++;
    src = g.meta.src_port;
    if (src >= nsrc) begin
      error($sformatf("frame with source port %0d", src));
      return;
    end
    got_rx_check(src, g);
    // frames that may be lost and are not this one
    while (exp_q[src].size() > 0 && may_drop_q[src][0] && !exp_q[src][0].same_bytes(
        g, msg
    ) && !aborted_like(
        exp_q[src][0], g
    )) begin
      lost++;
      lost_bytes += exp_q[src][0].len();
      lost_src[src]++;
      skipped_src[src]++;
      void'(exp_q[src].pop_front());
      void'(may_drop_q[src].pop_front());
      void'(sent_q[src].pop_front());
    end
    if (exp_q[src].size() == 0) begin
      error($sformatf("unexpected frame from source %0d, %0d bytes: %s", src, g.len(), g.hex(32)));
      return;
    end
    e = exp_q[src].pop_front();
    may = may_drop_q[src].pop_front();
    sent = sent_q[src].pop_front();
    // only a frame that a reset of its source may have cut (its rows may all have been read
    // before the reset was seen: then it is complete, but still marked)
    if (may && !(e.mac_err && e.same_bytes(g, msg)) && aborted_like(e, g)) begin
      // cut by a reset of its source: completed at its announced length, marked err
      lost_src[src]++;
      n_aborted++;
      if (!e.same_bytes(g, msg)) n_aborted_fill++;
      return;
    end
    if (!e.same_bytes(g, msg)) begin
      error($sformatf("source %0d frame '%s': %s", src, e.stack_name, msg));
      $display("  got:      %s", g.hex(48));
      $display("  expected: %s", e.hex(48));
    end
    msg = meta_diff(g.meta, e.meta);
    if (msg != "") error($sformatf("source %0d frame '%s' metadata:%s", src, e.stack_name, msg));
    if (g.mac_err !== e.mac_err || g.err_trunc !== e.err_trunc) begin
      error($sformatf(
            "source %0d frame '%s': error mark %0d, truncation %0d, expected %0d %0d",
            src,
            e.stack_name,
            g.mac_err | g.err_trunc,
            g.err_trunc,
            e.mac_err | e.err_trunc,
            e.err_trunc
            ));
    end
    // not before the frame is complete at the source: its last beat, or for a frame truncated
    // at the port maximum (committed there) its first beat
    ts_min = 0;
    if (sent != null) ts_min = e.err_trunc ? longint'(sent.t_first) : longint'(sent.t_last);
    if (longint'(g.meta.ts) > longint'(g.t_first) || longint'(g.meta.ts) < ts_min) begin
      error($sformatf(
            "source %0d frame '%s': timestamp %0d, complete at %0d, start taken at %0d",
            src,
            e.stack_name,
            g.meta.ts,
            ts_min,
            g.t_first
            ));
    end
  endfunction

  // g is e cut by a reset of its source (aggregator chapter, "Hazards", source reset): the
  // frame completed with filler rows at its announced length, marked err without the
  // truncation mark, its metadata unchanged; its first row was read before the reset (a frame
  // whose first row had not gone out is skipped), so that row's bytes are e's.
  function bit aborted_like(ita_frame e, ita_frame g);
    if (!tolerate_aborted || !g.mac_err || g.err_trunc || g.len() != e.len()) return 0;
    if (meta_diff(g.meta, e.meta) != "") return 0;
    for (int unsigned i = 0; i < nbytes && i < e.len(); i++) if (g.data[i] !== e.data[i]) return 0;
    return 1;
  endfunction

  // A reset of source src (its domain, or the core) reaches the frames still expected from it:
  // each may now be lost, or come out cut and marked err (tolerate_aborted).
  function void allow_drop(int unsigned src);
    foreach (may_drop_q[src][i]) may_drop_q[src][i] = 1'b1;
  endfunction

  // Receive events count every frame put on the core bus, with its length.
  local function void got_rx_check(int unsigned src, ita_frame g);
    exp_rx[src]++;
    exp_rx_bytes[src] += g.len();
  endfunction

  // A core reset: every frame still expected is forgotten (each must have been allowed to
  // drop), and the receive events of frames cut by the reset are not compared (the counts
  // are set equal at this point).
  function void forget_all();
    foreach (exp_q[s]) begin
      foreach (may_drop_q[s][i]) begin
        if (!may_drop_q[s][i])
          error($sformatf(
                "source %0d: frame '%s' expected but a core reset came first",
                s,
                exp_q[s][i].stack_name
                ));
      end
      lost_src[s] += exp_q[s].size();
      exp_q[s].delete();
      may_drop_q[s].delete();
      sent_q[s].delete();
      got_rx[s] = exp_rx[s];
      got_rx_bytes[s] = exp_rx_bytes[s];
    end
  endfunction

  function bit drained();
    foreach (exp_q[s]) begin
      foreach (may_drop_q[s][i]) if (!may_drop_q[s][i]) return 0;
    end
    return 1;
  endfunction

  // End of the run: every expected frame came out (or, where allowed, was lost), the drop
  // events equal the expected drops (count and bytes; lost frames counted as overflow drops
  // where lost_is_overflow), and the receive events equal the frames that came out.
  function void final_check(bit lost_is_overflow);
    foreach (exp_q[s]) begin
      while (exp_q[s].size() > 0) begin
        if (may_drop_q[s][0]) begin
          lost++;
          lost_bytes += exp_q[s][0].len();
          lost_src[s]++;
        end else begin
          error($sformatf(
                "source %0d: frame '%s' (%0d bytes) never came out",
                s,
                exp_q[s][0].stack_name,
                exp_q[s][0].len()
                ));
        end
        void'(exp_q[s].pop_front());
        void'(may_drop_q[s].pop_front());
        void'(sent_q[s].pop_front());
      end
    end
    if (lost_is_overflow) begin
      exp_drop[DROP_ING_OVERFLOW] += lost;
      exp_drop_bytes[DROP_ING_OVERFLOW] += lost_bytes;
    end
    foreach (exp_drop[r]) begin
      if (exp_drop[r] != got_drop[r] || exp_drop_bytes[r] != got_drop_bytes[r]) begin
        error($sformatf(
              "drop reason %0d (%s): %0d events of %0d bytes, expected %0d of %0d",
              r,
              drop_reason_e'(r),
              got_drop[r],
              got_drop_bytes[r],
              exp_drop[r],
              exp_drop_bytes[r]
              ));
      end
    end
    for (int unsigned p = 0; p < nsrc; p++) begin
      if (got_rx[p] != exp_rx[p] || got_rx_bytes[p] != exp_rx_bytes[p]) begin
        error($sformatf(
              "receive events of source %0d: %0d frames %0d bytes, expected %0d %0d",
              p,
              got_rx[p],
              got_rx_bytes[p],
              exp_rx[p],
              exp_rx_bytes[p]
              ));
      end
    end
  endfunction
endclass : ita_ing_sb
