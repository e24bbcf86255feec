// ita_ped_sb: the dispatcher's scoreboard (specification, dispatcher chapter).
//
// Per port the frames in dequeue order. At the read context's load a frame is marked
// discarded when the port's transmit enable was low in that cycle; a discarded frame never
// reaches its port and is counted on o_evt_drop (DROP_TX_DISABLED, its length), in the order
// of the final reads, from the cycle of its final read on (the drop event queue is first-word
// fall-through: an event shows once its read is on o_rd_req and the one before it, whatever
// its reason, was taken), held while the merge is busy. Every other frame reaches its port
// byte for byte, in order, the trap header first on the CPU port, tuser with the last beat
// exactly for a frame with a bad cell count.
// Transmit events (chapter, Transmit records; latency table "last beat of a frame taken by
// the MAC to o_evt_tx"): once the MAC model took a frame's last beat, a frame sent whole is
// due on o_evt_tx (port, edited stream bytes), in order per port, within EVT_LO to EVT_HI
// core cycles (1 port cycle + 4 to 5 core cycles + the merge's round robin + register, with
// the sampling phases); a port whose earlier known-bad frame waits for the drop event queue,
// or that was reset a short while ago, holds its later records back (owed frames and aborts
// go first): for those frames only the order and the lower bound are checked. A known-bad
// frame is due as DROP_TX_ABORT_BAD with its stream bytes, matched per frame by its bytes.
// Frames lost to a reset of their port clock are DROP_TX_ABORT_RESET events with 0 bytes:
// each must come during a reset of a port or within RST_EVT_WIN cycles after its release,
// and their number must equal the frames the bench found lost (drop events carry no port).
// Trace records (chapter, Trace records) of frames with trace set: o_trc_edit per frame that
// is not discarded (port, trace id, routed, the operations applied, trap header, delta,
// len_out, ttl_out, vid_out from the bench's editor model), exactly RD_LAT + 2 cycles after
// the final read of a frame without bubbles, after it and before its receipt otherwise;
// o_trc_tx per transmit event (port, id, aborted, cause, len; ts = i_ts of the cycle before
// the record) in the cycle of the frame's o_evt_tx, per known-bad frame, per frame lost to a
// port reset (len 0, cause 1), and for a discarded frame one cycle after its final read is on
// o_rd_req (cause 2, its length). Every traced frame that is not discarded must have its
// transmit record; a missing one is an error.
// Resets: after a reset of a port's domain the frames that had been read up to M cycles
// after its release may be lost (the transmit FIFO restarts empty, the tail of the frame
// being written is dropped), every later one must arrive. After a core reset the frame in
// progress on each port's stream at the reset (its
// first beat taken, or a beat shown; the MAC model tells) must end, complete or cut after a
// multiple of 8 bytes and ended with the abort beat (tlast, tuser, tkeep 0x01, data zero);
// the two-entry output slice may hold the next frame's first beat behind a completed frame's
// last one, so after a completed one (or with none in progress) the next frame may show as
// that beat and the abort beat. Nothing else from before the reset arrives (no transmit
// event either); an owed frame that never ends fails the drain and the end of the run.
class ita_ped_sb;
  typedef struct {
    longint       lo;
    longint       hi;
    ita_ped_frame f;
  } evt_t;

  // Final read on o_rd_req to the editor's trace record (chapter, Pipeline and latency). The
  // data is on i_rd_data BM_RD_LAT cycles after the read; "data to editor output 3" has stage
  // 1 work in that cycle, stage 2 (B) in the next and stage 3 (C) in the one after, the
  // output register showing the word at data + 3. The record is registered one cycle after
  // stage B has the word, beside stage C: it shows at data + 2. The chapter names the stages
  // 1 to 3 in the editor's row and B and C in the trace row; this reading of the letters is
  // the bench's.
  localparam int unsigned TRC_EDIT_LAT = RD_LAT + 2;
  localparam int unsigned BUB_WAIT_MAX = 40000;  // the environment's progress limit
  // A DROP_TX_ABORT_RESET event comes during a port reset or at most this many core cycles
  // after its release (the owed frames go first through the merge and the drop event queue,
  // which drains while the merge is not busy).
  localparam int unsigned RST_EVT_WIN = 400;
  // After a port reset, records of that port wait behind its owed frames for this long.
  localparam int unsigned RST_RELAX = 400;
  // Clock periods (ps), for the transmit event's bound
  int unsigned core_ps = 1600;
  int unsigned tx_ps[NP];
  // The timestamp driven on i_ts: ts_base + the core cycle of the drive
  ts_t ts_base = '0;

  localparam int unsigned LOST_MARGIN = 8;  // core cycles after a port reset's release

  virtual ita_tb_ped_if vif;
  ita_ped_frame exp[NP][$];  // dequeued, not yet received (or known lost)
  ita_ped_frame drop_exp[$];  // discarded frames whose final read was issued
  evt_t evt_q[NP][$];  // transmit events due, per port
  evt_t bad_q[$];  // known-bad frames received, their DROP_TX_ABORT_BAD due
  int unsigned bad_wait[NP];  // per port: of them not yet seen
  // Trace records due: editor records per port (final-read order), transmit records of
  // frames received per port (receipt order), discarded frames' records (final-read order)
  ita_ped_frame trc_ed_q[NP][$];
  ita_ped_frame trc_tx_q[NP][$];
  ita_ped_frame trc_disc_q[$];
  bit trc_need[ita_ped_frame];  // the frame's transmit record is required
  bit trc_rst_seen[ita_ped_frame];  // a port-reset record came for the not yet lost frame
  ita_ped_frame lost_q[$];  // frames found lost to a port reset (traced ones)
  longint rst_start[NP];  // core cycle at which the port's reset was first seen
  bit in_rst[NP];
  longint rst_rel[NP];  // core cycle of the last release of the port's reset
  // After a core reset: the frames of each port loaded and sent before it, in order
  ita_ped_frame grace_q[NP][$];
  bit owed[NP];  // a frame was in progress on the stream: the first of grace_q must end
  bit tail_on[NP];  // the next of grace_q may still show as one beat and the abort beat
  // Transmit enable driven in the last cycles (index: cycle mod 8)
  logic [MAX_PORTS-1:0] en_hist[8];
  // Drop event bookkeeping
  bit prev_drop_vld = 0;
  bit prev_drop_busy = 0;
  cnt_evt_t prev_drop;
  longint last_taken = -1;
  bit head_shown = 0;
  longint last_progress = 0;
  // Statistics
  int unsigned errors = 0;
  int unsigned n_resp = 0;
  int unsigned n_exp_sent = 0;
  int unsigned n_exp_disc = 0;
  int unsigned n_rx = 0;
  int unsigned n_rx_port[NP];
  int unsigned n_bad_rx = 0;
  int unsigned n_mcast_rx = 0;
  int unsigned n_cpu_rx = 0;
  int unsigned n_drop_evt = 0;
  int unsigned n_drop_held = 0;
  int unsigned n_drop_lat = 0;  // drop events whose first cycle was checked
  int unsigned n_evt_tx = 0;
  int unsigned n_edited_rx = 0;  // received frames whose descriptor asked for an edit
  int delta_seen[int];  // length changes of received edited frames
  int unsigned n_lost = 0;  // frames lost to a port reset
  int unsigned n_aborted = 0;  // frames ended by a core reset's abort beat
  int unsigned n_completed_in_reset = 0;
  int unsigned n_owed = 0;  // frames in progress at a core reset (must end)
  int unsigned n_tail_aborted = 0;  // next frames shown as one beat and the abort beat
  int unsigned n_resets_core = 0;
  int unsigned n_lost_port = 0;  // lost to a port reset, outside a core reset's grace
  int unsigned n_rst_evt = 0;  // DROP_TX_ABORT_RESET events taken
  int unsigned n_bad_evt = 0;  // DROP_TX_ABORT_BAD events taken
  int unsigned n_evt_bound = 0;  // o_evt_tx checked against the upper bound
  int evt_lat_lo = 1000;  // receipt to o_evt_tx, core cycles, of those
  int evt_lat_hi = -1;
  int unsigned n_trc_ed = 0;
  int unsigned n_trc_ed_exact = 0;
  int unsigned n_trc_tx = 0;
  int unsigned n_trc_tx_kind[4];  // sent, bad, reset, disabled
  int unsigned n_trc_tx_miss = 0;  // transmit records missing (each required one an error)
  int unsigned n_trc_tx_need = 0;  // required (and checked)

  function new(virtual ita_tb_ped_if vif);
    this.vif = vif;
    foreach (rst_rel[p]) rst_rel[p] = -1000;
    foreach (owed[p]) owed[p] = 0;
    foreach (tail_on[p]) tail_on[p] = 0;
    foreach (n_rx_port[p]) n_rx_port[p] = 0;
    foreach (en_hist[i]) en_hist[i] = '1;
    foreach (bad_wait[p]) bad_wait[p] = 0;
    foreach (in_rst[p]) in_rst[p] = 0;
    foreach (rst_start[p]) rst_start[p] = -1000;
    foreach (tx_ps[p]) tx_ps[p] = 2560;
    foreach (n_trc_tx_kind[k]) n_trc_tx_kind[k] = 0;
  endfunction

  // Receipt (the MAC model's step that took the last beat) to o_evt_tx: the handshake half a
  // port cycle later, the record written one port cycle after it, 4 to 5 core cycles through
  // the record crossing and register, at most all_ports - 1 cycles of the merge's round
  // robin; one core cycle of sampling phase on each side.
  function longint evt_lo(int unsigned p);
    return longint'((3 * tx_ps[p]) / (2 * core_ps)) + 4 - 1;
  endfunction
  function longint evt_hi(int unsigned p);
    return longint'((3 * tx_ps[p] + 2 * core_ps - 1) / (2 * core_ps)) + 5 + (NP - 1) + 1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 400) $display("ERROR cycle %0d: %s", vif.cyc, msg);
  endfunction

  function void note_enable(logic [MAX_PORTS-1:0] en);
    en_hist[vif.cyc%8] = en;
  endfunction

  // ---------------------------------------------------------------------------------------
  // From the models
  // ---------------------------------------------------------------------------------------
  function void responded(ita_ped_frame f);
    exp[f.port].push_back(f);
    n_resp++;
    last_progress = vif.cyc;
  endfunction

  function void loaded(ita_ped_frame f);
    f.discard = (f.port < NM) && !en_hist[f.t_load%8][f.port];
    if (f.discard) n_exp_disc++;
    else n_exp_sent++;
  endfunction

  function void final_read(ita_ped_frame f);
    last_progress = vif.cyc;
    if (!f.loaded) begin
      error($sformatf("%s: final read before its read context loaded it", f.str()));
      return;
    end
    if (f.discard) begin
      drop_exp.push_back(f);
      if (f.pkt.trace) trc_disc_q.push_back(f);
    end else if (f.pkt.trace) begin
      trc_ed_q[f.port].push_back(f);
      // Every traced frame that is not discarded has its transmit record (chapter, Trace
      // records: the transmit trace table holds every frame in flight on a port).
      trc_need[f] = 1'b1;
    end
  endfunction

  // The frame's transmit event (or its abort, or its loss) was seen at cycle t.
  local function void evt_seen(ita_ped_frame f, longint t);
    if (f.t_evt < 0) f.t_evt = t;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Events of this cycle
  // ---------------------------------------------------------------------------------------
  // o_evt_tx: the frame at the head of its port's queue of frames the MAC took whole, in its
  // window (see the head of the file).
  function void sample_tx();
    cnt_evt_t e;
    e = vif.evt_tx;
    foreach (evt_q[p]) begin
      if (evt_q[p].size() > 0 && evt_q[p][0].hi < vif.cyc) begin
        error($sformatf(
              "%s: no o_evt_tx from %0d to %0d cycles after the MAC took its last beat",
              evt_q[p][0].f.str(),
              evt_q[p][0].lo - evt_q[p][0].f.t_rx,
              evt_q[p][0].hi - evt_q[p][0].f.t_rx
              ));
        evt_seen(evt_q[p][0].f, vif.cyc);
        void'(evt_q[p].pop_front());
      end
    end
    if (e.vld) begin
      if (int'(e.idx) >= int'(NP) || evt_q[e.idx].size() == 0) begin
        error($sformatf("o_evt_tx (idx %0d, %0d bytes) without a frame due", e.idx, e.bytes));
      end else begin
        evt_t         x;
        ita_ped_frame f;
        x = evt_q[e.idx].pop_front();
        f = x.f;
        f.t_evt = vif.cyc;
        if (vif.cyc < x.lo || (int'(e.bytes) != int'(f.stream_len()))) begin
          error($sformatf(
                "%s: o_evt_tx %0d cycles after the MAC took its last beat (%0d to %0d), %s",
                f.str(),
                vif.cyc - f.t_rx,
                x.lo - f.t_rx,
                x.hi - f.t_rx,
                $sformatf(
                    "bytes %0d, expected %0d", e.bytes, f.stream_len()
                )
                ));
        end
        if (x.hi - x.lo < BUB_WAIT_MAX) begin
          n_evt_bound++;
          if (int'(vif.cyc - f.t_rx) < evt_lat_lo) evt_lat_lo = int'(vif.cyc - f.t_rx);
          if (int'(vif.cyc - f.t_rx) > evt_lat_hi) evt_lat_hi = int'(vif.cyc - f.t_rx);
        end
        n_evt_tx++;
      end
    end
  endfunction

  // A port's reset as seen from the MAC models (called each core cycle).
  function void note_port_reset(int unsigned p, bit rst);
    if (rst && !in_rst[p]) rst_start[p] = vif.cyc;
    in_rst[p] = rst;
  endfunction

  local function bit rst_window();
    foreach (in_rst[p]) begin
      if (in_rst[p] || (vif.cyc <= rst_rel[p] + RST_EVT_WIN)) return 1;
    end
    return 0;
  endfunction

  // An aborted frame's drop event (DROP_TX_ABORT_BAD or DROP_TX_ABORT_RESET), taken or shown.
  local function void abort_evt(cnt_evt_t e, bit busy);
    if (e.idx == 8'(DROP_TX_ABORT_RESET)) begin
      if (e.bytes != 0) error($sformatf("DROP_TX_ABORT_RESET with %0d bytes, expected 0", e.bytes));
      if (!rst_window()) begin
        error("DROP_TX_ABORT_RESET outside a port reset and its release window");
      end
      if (!busy) n_rst_evt++;
      return;
    end
    // DROP_TX_ABORT_BAD: a known-bad frame received, with its stream bytes, in its window.
    begin
      int k;
      k = -1;
      foreach (bad_q[i]) begin
        if (k < 0 && int'(bad_q[i].f.stream_len()) == int'(e.bytes) && vif.cyc >= bad_q[i].lo)
          k = i;
      end
      if (k < 0) begin
        error($sformatf(
              "DROP_TX_ABORT_BAD of %0d bytes without a known-bad frame received %s",
              e.bytes,
              "before it"
              ));
        return;
      end
      if (!busy) begin
        evt_seen(bad_q[k].f, vif.cyc);
        bad_wait[bad_q[k].f.port]--;
        bad_q.delete(k);
        n_bad_evt++;
      end
    end
  endfunction

  // busy: i_evt_drop_busy as driven for this cycle (an event is taken when it is low).
  function void sample_drop(bit busy);
    cnt_evt_t e;
    e = vif.evt_drop;
    if (prev_drop_vld && prev_drop_busy && (!e.vld || (e != prev_drop))) begin
      error("o_evt_drop changed or withdrawn while the merge was busy");
    end
    if (e.vld && (e.idx == 8'(DROP_TX_ABORT_BAD) || e.idx == 8'(DROP_TX_ABORT_RESET))) begin
      // An aborted frame's event: ahead of any discarded frame's in the queue
      abort_evt(e, busy);
      if (!busy) last_taken = vif.cyc;
    end else if (e.vld) begin
      if (drop_exp.size() == 0) begin
        error($sformatf("o_evt_drop (idx %0d, %0d bytes) without a discarded frame", e.idx, e.bytes
              ));
      end else begin
        ita_ped_frame f;
        longint       t_exp;
        f = drop_exp[0];
        if (!head_shown) begin
          // First cycle of this event: its final read's cycle, or the one after the previous
          // event was taken.
          t_exp = (f.t_rd_last > last_taken + 1) ? f.t_rd_last : last_taken + 1;
          n_drop_lat++;
          if (vif.cyc != t_exp) begin
            error($sformatf(
                  "%s: drop event first shown in cycle %0d, expected %0d", f.str(), vif.cyc, t_exp
                  ));
          end
          head_shown = 1;
        end
        if ((e.idx != 8'(DROP_TX_DISABLED)) || (int'(e.bytes) != int'(f.b.len))) begin
          error($sformatf(
                "%s: drop event idx %0d bytes %0d, expected %0d, %0d bytes",
                f.str(),
                e.idx,
                e.bytes,
                DROP_TX_DISABLED,
                f.b.len
                ));
        end
        if (busy) begin
          n_drop_held++;
        end else begin
          void'(drop_exp.pop_front());
          n_drop_evt++;
          last_taken = vif.cyc;
          head_shown = 0;
        end
      end
    end else if (drop_exp.size() > 0) begin
      longint t_exp;
      t_exp = (drop_exp[0].t_rd_last > last_taken + 1) ? drop_exp[0].t_rd_last : last_taken + 1;
      if (vif.cyc >= t_exp) begin
        error($sformatf("%s: no drop event in cycle %0d", drop_exp[0].str(), vif.cyc));
        void'(drop_exp.pop_front());
        last_taken = vif.cyc;
      end
    end
    prev_drop_vld  = e.vld;
    prev_drop_busy = busy;
    prev_drop      = e;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------------------
  function void port_reset_done(int unsigned p);
    rst_rel[p] = vif.cyc;
  endfunction

  // Frame f is lost to a reset of its port clock: a DROP_TX_ABORT_RESET is owed for it, and
  // for a traced one a transmit record of cause 1 (it may have come already).
  local function void lost_port(ita_ped_frame f);
    n_lost++;
    n_lost_port++;
    evt_seen(f, vif.cyc);
    if (f.pkt.trace) begin
      foreach (trc_ed_q[f.port][i]) begin
        if (trc_ed_q[f.port][i] == f) begin
          error($sformatf("%s: lost to a port reset without its editor trace record", f.str()));
          trc_ed_q[f.port].delete(i);
          break;
        end
      end
      if (trc_rst_seen.exists(f)) trc_rst_seen.delete(f);
      else lost_q.push_back(f);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Trace taps
  // ---------------------------------------------------------------------------------------
  // ts in a record: i_ts of the cycle before the one that shows it (the merge's cycle; the
  // record is registered).
  local function bit ts_ok(ts_t ts);
    return ts == ts_t'(ts_base + ts_t'(vif.cyc) - ts_t'(1));
  endfunction

  local function void trc_edit_seen(trc_tap_t t);
    trc_edit_t    r;
    ita_ped_frame f;
    int unsigned  p;
    int           k;
    longint       lo;
    string        why;
    r = trc_edit_t'(t.data[$bits(trc_edit_t)-1:0]);
    p = int'(r.port);
    n_trc_ed++;
    if (t.data[TRC_DATA_W-1:$bits(trc_edit_t)] != '0) error("o_trc_edit: bits above the record");
    if (t.last) error("o_trc_edit with last set");
    if (p >= NP || trc_ed_q[p].size() == 0) begin
      error($sformatf("o_trc_edit port %0d id %04h without a traced frame due", p, t.id));
      return;
    end
    k = -1;
    foreach (trc_ed_q[p][i]) if (k < 0 && trc_ed_q[p][i].pkt.trace_id == t.id) k = i;
    if (k != 0) begin
      error($sformatf(
            "o_trc_edit port %0d id %04h: expected %s first (found at %0d)",
            p,
            t.id,
            trc_ed_q[p][0].str(),
            k
            ));
      if (k < 0) return;
    end
    f = trc_ed_q[p][k];
    trc_ed_q[p].delete(k);
    lo  = f.t_rd_last + TRC_EDIT_LAT + f.nbub;
    why = "";
    if (f.nbub == 0) begin
      n_trc_ed_exact++;
      if (vif.cyc != lo)
        why = {
          why,
          $sformatf(
              " cycle %0d after the final read, expected %0d",
              vif.cyc - f.t_rd_last,
              lo - f.t_rd_last
          )
        };
    end else if (vif.cyc < lo) begin
      why = {
        why,
        $sformatf(
            " cycle %0d after the final read, expected from %0d",
            vif.cyc - f.t_rd_last,
            lo - f.t_rd_last
        )
      };
    end
    if (r.routed != f.tr_routed) why = {why, $sformatf(" routed %0d", r.routed)};
    if (r.vlan_op != f.tr_op0) why = {why, $sformatf(" vlan_op %0d/%0d", r.vlan_op, f.tr_op0)};
    if (r.vlan1_op != f.tr_op1) why = {why, $sformatf(" vlan1_op %0d/%0d", r.vlan1_op, f.tr_op1)};
    if (r.mpls_op != f.tr_mop) why = {why, $sformatf(" mpls_op %0d/%0d", r.mpls_op, f.tr_mop)};
    if (r.trap_hdr != f.is_cpu()) why = {why, $sformatf(" trap_hdr %0d", r.trap_hdr)};
    if (r.delta != 6'(f.delta)) why = {why, $sformatf(" delta %0d/%0d", $signed(r.delta), f.delta)};
    if (int'(r.len_out) != int'(f.edata.size())) begin
      why = {why, $sformatf(" len_out %0d/%0d", r.len_out, f.edata.size())};
    end
    if (r.ttl_out != f.tr_ttl) why = {why, $sformatf(" ttl_out %0d/%0d", r.ttl_out, f.tr_ttl)};
    if (r.vid_out != f.tr_vid) why = {why, $sformatf(" vid_out %0d/%0d", r.vid_out, f.tr_vid)};
    if (why != "") error($sformatf("%s: o_trc_edit (got/expected):%s", f.str(), why));
  endfunction

  // kind: 0 sent, 1 known bad, 2 port-clock reset, 3 transmit disabled
  local function void trc_tx_check(ita_ped_frame f, trc_tx_t r, int unsigned kind);
    string why;
    int unsigned len;
    why = "";
    case (kind)
      0: len = f.stream_len();
      1: len = f.stream_len();
      2: len = 0;
      default: len = f.b.len;
    endcase
    if (r.aborted != (kind != 0)) why = {why, $sformatf(" aborted %0d", r.aborted)};
    if (kind != 0 && int'(r.cause) != int'(kind) - 1) why = {why, $sformatf(" cause %0d", r.cause)};
    if (int'(r.len) != int'(len)) why = {why, $sformatf(" len %0d, expected %0d", r.len, len)};
    if (kind != 3 && !ts_ok(r.ts)) begin
      why = {why, $sformatf(" ts %08h, expected %08h", r.ts, ts_t'(ts_base + ts_t'(vif.cyc) - 1))};
    end
    if (kind == 0 && f.t_evt != vif.cyc) begin
      why = {why, $sformatf(" in cycle %0d, its o_evt_tx in %0d", vif.cyc, f.t_evt)};
    end
    if (kind == 3 && vif.cyc != f.t_rd_last + 1) begin
      why = {why, $sformatf(" %0d cycles after the final read, expected 1", vif.cyc - f.t_rd_last)};
    end
    if (why != "") error($sformatf("%s: o_trc_tx kind %0d:%s", f.str(), kind, why));
    n_trc_tx_kind[kind]++;
  endfunction

  local function void trc_tx_seen(trc_tap_t t);
    trc_tx_t r;
    int unsigned p;
    int k;
    r = trc_tx_t'(t.data[$bits(trc_tx_t)-1:0]);
    p = int'(r.port);
    n_trc_tx++;
    if (t.data[TRC_DATA_W-1:$bits(trc_tx_t)] != '0) error("o_trc_tx: bits above the record");
    if (!t.last) error($sformatf("o_trc_tx port %0d id %04h without last", p, t.id));
    if (p >= NP) begin
      error($sformatf("o_trc_tx port %0d out of range", p));
      return;
    end
    // A discarded frame's record (cause 2)
    if (r.aborted && r.cause == 2'd2) begin
      k = -1;
      foreach (trc_disc_q[i])
      if (k < 0 && trc_disc_q[i].port == p && trc_disc_q[i].pkt.trace_id == t.id) k = i;
      if (k < 0) begin
        error($sformatf(
              "o_trc_tx port %0d id %04h, transmit disabled, no discarded frame due", p, t.id));
        return;
      end
      if (k != 0)
        error($sformatf("o_trc_tx of a discarded frame out of final-read order (%0d)", k));
      trc_tx_check(trc_disc_q[k], r, 3);
      trc_disc_q.delete(k);
      return;
    end
    // A port-clock reset's record (cause 1): a frame not received, lost or about to be.
    if (r.aborted && r.cause == 2'd1) begin
      k = -1;
      foreach (lost_q[i]) if (k < 0 && lost_q[i].port == p && lost_q[i].pkt.trace_id == t.id) k = i;
      if (k >= 0) begin
        trc_tx_check(lost_q[k], r, 2);
        lost_q.delete(k);
        return;
      end
      foreach (exp[p][i]) begin
        ita_ped_frame c;
        c = exp[p][i];
        // During the port's reset its release is not known yet: any frame read before it
        if (k < 0 && c.loaded && !c.discard && c.pkt.trace && c.pkt.trace_id == t.id &&
            !trc_rst_seen.exists(
                c
            ) && (lost_ok(
                c
            ) || (in_rst[p] && c.t_rd_first >= 0)))
          k = i;
      end
      if (k < 0) begin
        error($sformatf("o_trc_tx port %0d id %04h, port reset, no frame that may be lost", p, t.id
              ));
        return;
      end
      trc_tx_check(exp[p][k], r, 2);
      trc_rst_seen[exp[p][k]] = 1;
      return;
    end
    // Sent or known bad: the port's received traced frames in order; frames before the match
    // have no record (allowed only where the two-slot limitation applies).
    k = -1;
    foreach (trc_tx_q[p][i]) if (k < 0 && trc_tx_q[p][i].pkt.trace_id == t.id) k = i;
    if (k < 0) begin
      error($sformatf(
            "o_trc_tx port %0d id %04h aborted %0d cause %0d len %0d: no frame received %s",
            p,
            t.id,
            r.aborted,
            r.cause,
            r.len,
            "that it could be"
            ));
      return;
    end
    for (int i = 0; i < k; i++) trc_tx_missing(trc_tx_q[p][i]);
    trc_tx_check(trc_tx_q[p][k], r, trc_tx_q[p][k].bad ? 1 : 0);
    if (trc_need.exists(trc_tx_q[p][k])) begin
      if (trc_need[trc_tx_q[p][k]]) n_trc_tx_need++;
      trc_need.delete(trc_tx_q[p][k]);
    end
    for (int i = 0; i <= k; i++) void'(trc_tx_q[p].pop_front());
  endfunction

  local function void trc_tx_missing(ita_ped_frame f);
    n_trc_tx_miss++;
    if (trc_need.exists(f) && trc_need[f]) error($sformatf("%s: no o_trc_tx record", f.str()));
    if (trc_need.exists(f)) trc_need.delete(f);
  endfunction

  // Trace taps of this cycle (after sample_tx and sample_drop); stale transmit records.
  function void sample_trc();
    if (vif.trc_edit.vld) trc_edit_seen(vif.trc_edit);
    if (vif.trc_tx.vld) trc_tx_seen(vif.trc_tx);
    // A sent frame's record comes with its o_evt_tx: a frame whose event is past without one
    // has none.
    foreach (trc_tx_q[p]) begin
      while (trc_tx_q[p].size() > 0 && !trc_tx_q[p][0].bad && trc_tx_q[p][0].t_evt >= 0 &&
             trc_tx_q[p][0].t_evt < vif.cyc) begin
        trc_tx_missing(trc_tx_q[p][0]);
        void'(trc_tx_q[p].pop_front());
      end
    end
    if (trc_disc_q.size() > 0 && trc_disc_q[0].t_rd_last + 1 < vif.cyc) begin
      error($sformatf(
            "%s: discarded, no o_trc_tx one cycle after its final read", trc_disc_q[0].str()));
      void'(trc_disc_q.pop_front());
    end
    foreach (trc_ed_q[p]) begin
      if (trc_ed_q[p].size() > 0 && trc_ed_q[p][0].nbub == 0 &&
          trc_ed_q[p][0].t_rd_last + TRC_EDIT_LAT < vif.cyc) begin
        error(
            $sformatf(
            "%s: no o_trc_edit %0d cycles after its final read", trc_ed_q[p][0].str(), TRC_EDIT_LAT
            ));
        void'(trc_ed_q[p].pop_front());
      end
    end
  endfunction

  // The port's domain is in reset: a frame owed by a core reset is lost with the stream.
  function void port_in_reset(int unsigned p);
    owed[p]    = 0;
    tail_on[p] = 0;
    grace_q[p].delete();
  endfunction

  function void lost_partial(int unsigned p);
    port_in_reset(p);
  endfunction

  // got is frame f's stream cut after a multiple of 8 bytes (beats) and ended with the abort
  // beat; nbeats > 0 asks for exactly that many beats before the abort beat.
  local function bit abort_of(const ref byte unsigned got[$], input bit user,
                              input logic [7:0] keep, input ita_ped_frame f,
                              input int unsigned nbeats);
    byte unsigned want[$];
    f.stream(want);
    if (!user || (keep != 8'h01) || (got.size() < 1) || (got[got.size()-1] != 8'h00)) return 0;
    if (((got.size() - 1) % 8 != 0) || (got.size() - 1 >= want.size())) return 0;
    if ((nbeats > 0) && (got.size() - 1 != 8 * nbeats)) return 0;
    for (int unsigned i = 0; i + 1 < got.size(); i++) if (got[i] != want[i]) return 0;
    return 1;
  endfunction

  local function bit lost_ok(ita_ped_frame f);
    return (f.t_rd_first >= 0) && (f.t_rd_first <= rst_rel[f.port] + LOST_MARGIN);
  endfunction

  local function bit same(const ref byte unsigned a[$], const ref byte unsigned b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  local function string diff(const ref byte unsigned got[$], const ref byte unsigned want[$]);
    foreach (want[i]) begin
      if (i >= got.size()) return $sformatf("%0d bytes, expected %0d", got.size(), want.size());
      if (got[i] != want[i]) begin
        return $sformatf(
            "byte %0d = %02h, expected %02h (%0d bytes, expected %0d)",
            i,
            got[i],
            want[i],
            got.size(),
            want.size()
        );
      end
    end
    return $sformatf("%0d bytes, expected %0d", got.size(), want.size());
  endfunction

  // A frame received on port p. keep: tkeep of its last beat.
  function void rx(int unsigned p, const ref byte unsigned got[$], bit user, logic [7:0] keep,
                   bit core_reset_seen);
    byte unsigned want[$];
    ita_ped_frame f;
    last_progress = vif.cyc;
    // The frame in progress at a core reset: complete, or cut with the abort beat.
    while (owed[p]) begin
      if (grace_q[p].size() == 0) begin
        error($sformatf("port %0d: a frame was in progress at a core reset, none was sent", p));
        owed[p] = 0;
        return;
      end
      f = grace_q[p][0];
      f.stream(want);
      if (same(got, want) && (user == f.bad)) begin
        n_completed_in_reset++;
        void'(grace_q[p].pop_front());
        owed[p]    = 0;
        tail_on[p] = 1;
        return;
      end
      if (abort_of(got, user, keep, f, 0)) begin
        n_aborted++;
        owed[p] = 0;
        grace_q[p].delete();
        return;
      end
      if (lost_ok(f)) begin
        void'(grace_q[p].pop_front());
        n_lost++;
        continue;
      end
      error($sformatf(
            "port %0d: the frame in progress at the core reset, %s, %s, tuser %0d: %s",
            p,
            f.str(),
            diff(
                got, want
            ),
            user,
            "neither complete nor cut with the abort beat"
            ));
      owed[p] = 0;
      grace_q[p].delete();
      return;
    end
    // Behind a completed one (or none in progress): the next frame's first beat and the abort.
    if (tail_on[p]) begin
      tail_on[p] = 0;
      if ((grace_q[p].size() > 0) && abort_of(got, user, keep, grace_q[p][0], 1)) begin
        n_tail_aborted++;
        grace_q[p].delete();
        return;
      end
      grace_q[p].delete();
    end
    if (core_reset_seen) begin
      error($sformatf("port %0d: frame ended by a core reset with no frame in progress", p));
      return;
    end
    forever begin
      // Discarded frames never reach the port.
      while (exp[p].size() > 0 && exp[p][0].loaded && exp[p][0].discard) void'(exp[p].pop_front());
      if (exp[p].size() == 0) begin
        error($sformatf("port %0d: frame of %0d bytes received, none expected", p, got.size()));
        return;
      end
      f = exp[p][0];
      if (!f.loaded) begin
        error($sformatf("port %0d: frame received before %s was loaded", p, f.str()));
        return;
      end
      f.stream(want);
      if (same(got, want) && (user == f.bad)) break;
      if (lost_ok(f)) begin
        void'(exp[p].pop_front());
        lost_port(f);
        continue;
      end
      error($sformatf(
            "port %0d: %s: %s, tuser %0d (expected %0d)", p, f.str(), diff(got, want), user, f.bad
            ));
      void'(exp[p].pop_front());
      return;
    end
    void'(exp[p].pop_front());
    // The MAC took the frame's last beat: its transmit event (or its abort) is due.
    f.t_rx = vif.cyc;
    begin
      evt_t x;
      x.f  = f;
      x.lo = vif.cyc + evt_lo(p);
      x.hi = vif.cyc + evt_hi(p);
      if ((bad_wait[p] != 0) || (vif.cyc <= rst_rel[p] + RST_RELAX)) x.hi = x.lo + BUB_WAIT_MAX;
      if (f.bad) begin
        x.lo++;  // and the staging register
        bad_q.push_back(x);
        bad_wait[p]++;
      end else begin
        evt_q[p].push_back(x);
      end
    end
    if (f.pkt.trace) begin
      if (trc_rst_seen.exists(f)) begin
        error($sformatf("%s: received whole after an o_trc_tx of a port-reset abort", f.str()));
        trc_rst_seen.delete(f);
      end
      trc_tx_q[p].push_back(f);
      // Its editor record came before the MAC took the frame.
      foreach (trc_ed_q[p][i]) begin
        if (trc_ed_q[p][i] == f) begin
          error($sformatf("%s: received before its editor trace record", f.str()));
          trc_ed_q[p].delete(i);
          break;
        end
      end
    end
    n_rx++;
    n_rx_port[p]++;
    if (f.bad) n_bad_rx++;
    if (f.b.mcast) n_mcast_rx++;
    if (f.is_cpu()) n_cpu_rx++;
    if (f.edited) begin
      n_edited_rx++;
      delta_seen[f.delta] = 1;
    end
  endfunction

  // A core reset: what was dequeued is gone, except the frame in progress on each port's
  // stream (prog: the MAC models' view), and behind it possibly the next one's first beat.
  function void core_reset(bit prog[NP]);
    n_resets_core++;
    foreach (exp[p]) begin
      if (owed[p]) begin
        error($sformatf("port %0d: the frame in progress at the previous core reset never ended", p
              ));
      end
      grace_q[p].delete();
      foreach (exp[p][i]) begin
        if (exp[p][i].loaded && !exp[p][i].discard) grace_q[p].push_back(exp[p][i]);
      end
      owed[p]    = prog[p];
      tail_on[p] = !prog[p];
      if (prog[p]) n_owed++;
      exp[p].delete();
    end
    drop_exp.delete();
    foreach (evt_q[p]) evt_q[p].delete();
    bad_q.delete();
    foreach (bad_wait[p]) bad_wait[p] = 0;
    foreach (trc_ed_q[p]) trc_ed_q[p].delete();
    foreach (trc_tx_q[p]) trc_tx_q[p].delete();
    trc_disc_q.delete();
    trc_need.delete();
    trc_rst_seen.delete();
    lost_q.delete();
    prev_drop_vld = 0;
    last_taken    = -1;
    head_shown    = 0;
  endfunction

  // Frames still expected: 0 when every one was received, discarded or may have been lost.
  function int unsigned waiting();
    int unsigned n;
    n = 0;
    foreach (exp[p]) begin
      foreach (exp[p][i]) begin
        if (!(exp[p][i].loaded && exp[p][i].discard) && !lost_ok(exp[p][i])) n++;
      end
    end
    foreach (owed[p]) n += owed[p];
    foreach (evt_q[p]) n += evt_q[p].size();
    foreach (trc_ed_q[p]) n += trc_ed_q[p].size();
    return n + drop_exp.size() + bad_q.size() + trc_disc_q.size();
  endfunction

  // End of a run: what is left may only be discarded or lost.
  function void final_check();
    foreach (exp[p]) begin
      foreach (exp[p][i]) begin
        if (exp[p][i].loaded && exp[p][i].discard) continue;
        if (lost_ok(exp[p][i])) begin
          lost_port(exp[p][i]);
          continue;
        end
        error($sformatf("%s never received", exp[p][i].str()));
      end
      exp[p].delete();
    end
    foreach (owed[p]) begin
      if (owed[p])
        error($sformatf("port %0d: the frame in progress at a core reset never ended", p));
    end
    if (drop_exp.size() != 0) error($sformatf("%0d drop events never came", drop_exp.size()));
    foreach (bad_q[i]) error($sformatf("%s: no DROP_TX_ABORT_BAD", bad_q[i].f.str()));
    if (n_rst_evt != n_lost_port) begin
      error($sformatf(
            "%0d DROP_TX_ABORT_RESET events, %0d frames lost to port resets", n_rst_evt, n_lost_port
            ));
    end
    foreach (lost_q[i]) error($sformatf("%s: lost to a port reset, no o_trc_tx", lost_q[i].str()));
    foreach (trc_ed_q[p])
    foreach (trc_ed_q[p][i]) begin
      error($sformatf("%s: no o_trc_edit", trc_ed_q[p][i].str()));
    end
    foreach (trc_tx_q[p]) foreach (trc_tx_q[p][i]) trc_tx_missing(trc_tx_q[p][i]);
    foreach (trc_disc_q[i]) error($sformatf("%s: discarded, no o_trc_tx", trc_disc_q[i].str()));
    foreach (evt_q[p]) begin
      if (evt_q[p].size() != 0) begin
        error($sformatf("port %0d: %0d transmit events never came", p, evt_q[p].size()));
      end
    end
  endfunction
endclass : ita_ped_sb
