// ita_bmqm_disp: the dispatcher's side of BM: one read context per egress port walks each
// dequeued frame's cells with cell_rd_req_t, at most one read per cycle over all ports (round
// robin over the contexts that have a read ready), sets free on the last word it reads of
// each cell and last on the frame's final read (shared package, cell_rd_req_t). The next cell
// of a frame comes from the response of a read of the previous one (o_rd_rsp.next, not
// meaningful for a read of the frame's last cell). Every response must come the chapter's
// cell read latency (3) cycles after its request; the words are put back together and each
// frame is compared byte for byte with what was sent. BM's read hold (o_rd_hold) is honoured
// as the editor does (chapter "Packet editor and dispatcher", Read hold): in the cycle after a
// hold no read is issued (the read waits, the round robin does not move); the model checks
// that each hold is a one-cycle pulse at least 32 cycles after the previous one ("Buffer
// manager", Read hold, Spacing) and that it drove no read after a hold.
class ita_bmqm_disp;
  // One read in flight.
  typedef struct {
    ita_bmqm_frame f;
    int unsigned   k;       // cell of the frame
    int unsigned   w;       // word of the cell
    bit            last;
    bit            free;
    int unsigned   port;
    longint        t;
    bit            hammer;  // a repeated read of a held frame's first cell (no free)
  } rd_t;

  virtual ita_tb_bmqm_if vif;
  ita_bmqm_sb sb;
  int unsigned nbytes;
  int unsigned wpc;
  int unsigned nports;  // ports including the CPU port
  int unsigned rd_lat;
  // Knobs
  int unsigned idle_pct = 10;  // chance of a cycle without a read
  bit stall = 0;  // no regular reads
  // Repeated reads of the first cell of one enqueued frame that is not dequeued, without
  // free (as a multicast copy reads): they keep one bank busy in most cycles, so that every
  // new cell goes to the other bank until it runs out, then a write must wait for that bank.
  ita_bmqm_frame hammer_f = null;
  int unsigned hammer_pct = 0;
  int unsigned n_hammer = 0;
  local bit hammer_next_known = 0;
  local cell_ptr_t hammer_next;
  // Contexts: frames per port in dequeue order, and the position in the first of them
  ita_bmqm_frame ctx[][$];
  int unsigned pos_k[];
  int unsigned pos_w[];
  rd_t out[$];
  int unsigned rr = 0;
  // Statistics
  int unsigned n_reads = 0;
  int unsigned n_frames = 0;
  int unsigned errors = 0;
  int unsigned lat_min = 1000;
  int unsigned lat_max = 0;
  int unsigned n_deref = 0;  // final reads of copies (deref)
  int unsigned n_hold = 0;  // read holds seen
  int unsigned n_hold_skip = 0;  // cycles after a hold in which a read was ready but not issued
  int unsigned hold_gap_min = 0;  // least cycles from one hold to the next (0: fewer than two)
  local bit hold_prev = 0;  // o_rd_hold was high in the previous cycle
  local bit hold_seen = 0;
  local longint t_hold = 0;

  function new(virtual ita_tb_bmqm_if vif, int unsigned nbytes, int unsigned nports,
               int unsigned rd_lat);
    this.vif    = vif;
    this.nbytes = nbytes;
    this.wpc    = CELL_B / nbytes;
    this.nports = nports;
    this.rd_lat = rd_lat;
    ctx         = new[nports];
    pos_k       = new[nports];
    pos_w       = new[nports];
    flush();
  endfunction

  function void flush();
    hammer_f = null;
    hammer_next_known = 0;
    foreach (ctx[p]) ctx[p].delete();
    foreach (pos_k[p]) pos_k[p] = 0;
    foreach (pos_w[p]) pos_w[p] = 0;
    out.delete();
  endfunction

  function bit idle();
    if (out.size() != 0) return 0;
    foreach (ctx[p]) if (ctx[p].size() != 0) return 0;
    return 1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: dispatcher: %s", vif.cyc, msg);
  endfunction

  // A dequeued frame for the context of its port.
  function void push(ita_bmqm_frame f, int unsigned port);
    f.got = new[f.len];
    f.cells.delete();
    f.cells.push_back(f.enq.pkt.head);
    f.reads_total = 0;
    for (int unsigned k = 0; k < f.ncells(); k++) f.reads_total += words_of(f, k);
    f.reads_done = 0;
    ctx[port].push_back(f);
  endfunction

  function int unsigned words_of(ita_bmqm_frame f, int unsigned k);
    int unsigned rem;
    if (k + 1 < f.ncells()) return wpc;
    rem = f.len - CELL_B * k;
    return (rem + nbytes - 1) / nbytes;
  endfunction

  // Responses of this cycle.
  function void sample ();
    rd_t         r;
    int unsigned off;
    cell_ptr_t   nxt;
    if (out.size() > 0 && out[0].t + rd_lat < vif.cyc) begin
      error($sformatf("no response to the read of cycle %0d", out[0].t));
      void'(out.pop_front());
    end
    if (!vif.rd_rsp.vld) begin
      if (out.size() > 0 && out[0].t + rd_lat == vif.cyc) begin
        error($sformatf("no response %0d cycles after the read of cycle %0d", rd_lat, out[0].t));
        void'(out.pop_front());
      end
      return;
    end
    if (out.size() == 0) begin
      error("response without a read");
      return;
    end
    r = out.pop_front();
    if (vif.cyc - r.t < lat_min) lat_min = vif.cyc - r.t;
    if (vif.cyc - r.t > lat_max) lat_max = vif.cyc - r.t;
    if (r.t + rd_lat != vif.cyc) begin
      error($sformatf(
            "response %0d cycles after its read (specification %0d)", vif.cyc - r.t, rd_lat));
    end
    if ((vif.rd_rsp.port != port_t'(r.port)) || (vif.rd_rsp.last != r.last)) begin
      error($sformatf(
            "response port %0d last %0d, read was port %0d last %0d",
            vif.rd_rsp.port,
            vif.rd_rsp.last,
            r.port,
            r.last
            ));
    end
    if (r.hammer) begin
      check_hammer(r);
      return;
    end
    off = CELL_B * r.k + nbytes * r.w;
    for (int unsigned i = 0; i < nbytes; i++) begin
      if (off + i < r.f.len) r.f.got[off+i] = vif.rd_data[8*i+:8];
    end
    if (r.k + 1 < r.f.ncells()) begin
      nxt = vif.rd_rsp.next;
      if (32'(nxt) >= sb.ncells_cfg) begin
        error($sformatf("%s: next cell %0d out of range", r.f.str(), nxt));
      end else if (r.f.cells.size() == r.k + 1) begin
        if (r.f.exp_next.exists(r.k) && (r.f.exp_next[r.k] != nxt)) begin
          error($sformatf(
                "%s: cell %0d links to %0d, the link table read gave %0d",
                r.f.str(),
                r.k,
                nxt,
                r.f.exp_next[r.k]
                ));
        end
        r.f.cells.push_back(nxt);
        if (!r.f.mc) sb.cell_found(r.f, nxt);
        else sb.mc_cell_found(r.f.parent, nxt);
      end else if (r.f.cells[r.k+1] != nxt) begin
        error($sformatf("%s: words of cell %0d give two next cells", r.f.str(), r.k));
      end
    end
    if (r.free) sb.cell_returned();
    r.f.reads_done++;
    if (r.f.reads_done == r.f.reads_total) frame_read(r.f, r.port);
  endfunction

  // Start or stop (f = null) the repeated reads of frame f's first cell.
  function void set_hammer(ita_bmqm_frame f, int unsigned pct);
    hammer_f          = f;
    hammer_pct        = pct;
    hammer_next_known = 0;
  endfunction

  // A repeated read: the word as sent, the same link entry every time.
  local function void check_hammer(rd_t r);
    int unsigned off;
    off = nbytes * r.w;
    for (int unsigned i = 0; i < nbytes && off + i < r.f.len; i++) begin
      if (vif.rd_data[8*i+:8] !== r.f.data[off+i]) begin
        error($sformatf(
              "%s: repeated read of word %0d: byte %0d = %02h, sent %02h",
              r.f.str(),
              r.w,
              off + i,
              vif.rd_data[8*i+:8],
              r.f.data[off+i]
              ));
        break;
      end
    end
    if (r.f.ncells() > 1) begin
      if (hammer_next_known && (vif.rd_rsp.next != hammer_next)) begin
        error($sformatf(
              "%s: repeated read gives next cell %0d, earlier %0d",
              r.f.str(),
              vif.rd_rsp.next,
              hammer_next
              ));
      end
      hammer_next = vif.rd_rsp.next;
      hammer_next_known = 1;
    end
  endfunction

  // The hold of this cycle: returns 1 when the previous cycle had a hold (no read now).
  local function bit hold_step();
    bit skip;
    skip = hold_prev;
    if (!vif.rst_n) begin
      hold_prev = 0;
      hold_seen = 0;
      return 0;
    end
    hold_prev = (vif.rd_hold === 1'b1);
    if (vif.rd_hold !== 1'b0 && vif.rd_hold !== 1'b1) error("o_rd_hold is unknown");
    if (hold_prev) begin
      if (skip) error("o_rd_hold high in two cycles in a row");
      else if (hold_seen && (vif.cyc - t_hold < longint'(SPEC_HOLD_GAP))) begin
        error($sformatf(
              "read hold %0d cycles after the previous one (at least %0d)",
              vif.cyc - t_hold,
              SPEC_HOLD_GAP
              ));
      end
      if (hold_seen && ((hold_gap_min == 0) || (vif.cyc - t_hold < longint'(hold_gap_min)))) begin
        hold_gap_min = int'(vif.cyc - t_hold);
      end
      hold_seen = 1;
      t_hold    = vif.cyc;
      n_hold++;
    end
    return skip;
  endfunction

  // No read this cycle (the fields carry garbage).
  function void drive_idle();
    cell_rd_req_t req;
    void'(hold_step());
    req = cell_rd_req_t'($bits(cell_rd_req_t)'($urandom));
    req.vld = 1'b0;
    vif.rd_req <= req;
  endfunction

  local function void frame_read(ita_bmqm_frame f, int unsigned port);
    int bad;
    bad = -1;
    foreach (f.data[i]) begin
      if (f.got[i] !== f.data[i]) begin
        bad = i;
        break;
      end
    end
    if (bad >= 0) begin
      error($sformatf("%s: byte %0d read %02h, sent %02h", f.str(), bad, f.got[bad], f.data[bad]));
    end
    if (f.cells.size() != f.ncells()) begin
      error($sformatf(
            "%s: %0d cells in its chain, %0d expected", f.str(), f.cells.size(), f.ncells()));
    end
    n_frames++;
    sb.frame_read(f, port);
  endfunction

  // One cycle: at most one read.
  function void step();
    int            p;
    bit            found;
    rd_t           r;
    ita_bmqm_frame f;
    cell_rd_req_t  req;
    bit            skip;
    skip = hold_step();
    req = cell_rd_req_t'($bits(cell_rd_req_t)'($urandom));
    req.vld = 1'b0;
    found = 0;
    if (skip) begin
      // The cycle after a hold: nothing is issued; the read that was due waits.
      if (vif.rst_n && ((hammer_f != null) || (!stall && !idle()))) n_hold_skip++;
      vif.rd_req <= req;
      return;
    end
    if (vif.rst_n && (hammer_f != null) && ($urandom_range(0, 99) < hammer_pct)) begin
      r.f          = hammer_f;
      r.k          = 0;
      r.w          = $urandom_range(0, words_of(hammer_f, 0) - 1);
      r.last       = (hammer_f.ncells() == 1) && (r.w + 1 == words_of(hammer_f, 0));
      r.free       = 0;
      r.port       = $urandom_range(0, nports - 1);
      r.t          = vif.cyc;
      r.hammer     = 1;
      req.vld      = 1'b1;
      req.port     = port_t'(r.port);
      req.cell_ptr = hammer_f.enq.pkt.head;
      req.word     = 2'(r.w);
      req.free     = 1'b0;
      req.last     = r.last;
      req.deref    = 1'b0;
      out.push_back(r);
      n_reads++;
      n_hammer++;
      vif.rd_req <= req;
      return;
    end
    if (vif.rst_n && !stall && !(idle_pct != 0 && $urandom_range(0, 99) < idle_pct)) begin
      for (int i = 0; i < int'(nports); i++) begin
        p = (rr + i) % nports;
        if (ctx[p].size() == 0) continue;
        f = ctx[p][0];
        if (f.cells.size() <= pos_k[p]) continue;  // next cell not known yet
        // A port context may pause on its own.
        if ($urandom_range(0, 99) < 5) continue;
        found = 1;
        break;
      end
    end
    if (found) begin
      rr           = (p + 1) % nports;
      r.f          = f;
      r.k          = pos_k[p];
      r.w          = pos_w[p];
      r.last       = (r.k + 1 == f.ncells()) && (r.w + 1 == words_of(f, r.k));
      r.port       = p;
      r.t          = vif.cyc;
      r.hammer     = 0;
      req.vld      = 1'b1;
      req.port     = port_t'(p);
      req.cell_ptr = f.cells[r.k];
      req.word     = 2'(r.w);
      // A copy of a multicast frame never frees a cell; its final read dereferences the
      // frame's head cell (chapter "Buffer manager", Multicast references).
      req.free     = !f.mc && (r.w + 1 == words_of(f, r.k));
      r.free       = req.free;
      req.last     = r.last;
      req.deref    = f.mc && r.last;
      req.head     = f.enq.pkt.head;
      if (req.deref) n_deref++;
      out.push_back(r);
      n_reads++;
      if (req.free) sb.cell_freed(f, f.cells[r.k]);
      pos_w[p]++;
      if (pos_w[p] == words_of(f, r.k)) begin
        pos_w[p] = 0;
        pos_k[p]++;
        if (pos_k[p] == f.ncells()) begin
          void'(ctx[p].pop_front());
          pos_k[p] = 0;
        end
      end
    end
    vif.rd_req <= req;
  endfunction
endclass : ita_bmqm_disp
