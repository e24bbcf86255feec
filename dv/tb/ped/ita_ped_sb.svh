// ita_ped_sb: the dispatcher's scoreboard (specification, dispatcher chapter).
//
// Per port the frames in dequeue order. At the read context's load a frame is marked
// discarded when the port's transmit enable was low in that cycle; a discarded frame never
// reaches its port and is counted on o_evt_drop (DROP_TX_DISABLED, its length), in the order
// of the final reads, from the cycle of its final read on (the drop event queue is first-word
// fall-through: an event shows once its read is on o_rd_req and the one before it was taken),
// held while the merge is busy. Every other frame reaches its port byte for byte, in order,
// the trap header first on the CPU port, tuser with the last beat exactly for a frame with a
// bad cell count; its o_evt_tx (port, edited stream bytes) comes RD_LAT + 4 cycles after its
// last slot (response, three editor stages, dispatcher register), see sample_tx. Resets:
// after a reset of a port's domain the frames that had been read up to M cycles after its
// release may be lost (the transmit FIFO restarts empty, the tail of the frame being written
// is dropped), every later one must arrive. After a core reset the frame in progress on each
// port's stream at the reset (its
// first beat taken, or a beat shown; the MAC model tells) must end, complete or cut after a
// multiple of 8 bytes and ended with the abort beat (tlast, tuser, tkeep 0x01, data zero);
// the two-entry output slice may hold the next frame's first beat behind a completed frame's
// last one, so after a completed one (or with none in progress) the next frame may show as
// that beat and the abort beat. Nothing else from before the reset arrives; an owed frame
// that never ends fails the drain and the end of the run.
class ita_ped_sb;
  typedef struct {
    longint       lo;
    longint       hi;
    ita_ped_frame f;
  } evt_t;

  // Editor latency (chapter, Pipeline and latency: data to editor output 3).
  localparam int unsigned EDIT_LAT = 3;
  localparam int unsigned BUB_WAIT_MAX = 40000;  // the environment's progress limit

  localparam int unsigned LOST_MARGIN = 8;  // core cycles after a port reset's release

  virtual ita_tb_ped_if vif;
  ita_ped_frame exp[NP][$];  // dequeued, not yet received (or known lost)
  ita_ped_frame drop_exp[$];  // discarded frames whose final read was issued
  evt_t evt_q[NP][$];  // transmit events due, per port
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
  int unsigned n_evt_exact = 0;  // of frames without bubbles, at their exact cycle
  int unsigned n_edited_rx = 0;  // received frames whose descriptor asked for an edit
  int delta_seen[int];  // length changes of received edited frames
  int unsigned n_lost = 0;  // frames lost to a port reset
  int unsigned n_aborted = 0;  // frames ended by a core reset's abort beat
  int unsigned n_completed_in_reset = 0;
  int unsigned n_owed = 0;  // frames in progress at a core reset (must end)
  int unsigned n_tail_aborted = 0;  // next frames shown as one beat and the abort beat
  int unsigned n_resets_core = 0;

  function new(virtual ita_tb_ped_if vif);
    this.vif = vif;
    foreach (rst_rel[p]) rst_rel[p] = -1000;
    foreach (owed[p]) owed[p] = 0;
    foreach (tail_on[p]) tail_on[p] = 0;
    foreach (n_rx_port[p]) n_rx_port[p] = 0;
    foreach (en_hist[i]) en_hist[i] = '1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", vif.cyc, msg);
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
    if (f.discard) drop_exp.push_back(f);
    else begin
      longint lo;
      lo = vif.cyc + RD_LAT + EDIT_LAT + 1 + f.nbub;
      // A bubble needs an egress FIFO credit like a read: its cycle depends on the port's
      // drain, so with bubbles only the earliest cycle and the order are checked (a missing
      // event fails the drain and the end of the run).
      evt_q[f.port].push_back('{lo: lo, hi: lo + ((f.nbub == 0) ? 0 : BUB_WAIT_MAX), f: f});
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Events of this cycle
  // ---------------------------------------------------------------------------------------
  // o_evt_tx comes with the last output word's egress FIFO write (chapter "last word of a
  // frame to o_evt_tx": 0): RD_LAT + EDIT_LAT + 1 cycles after the frame's last slot. Without
  // bubbles the last slot is the final read; a bubble sends no read, so with B bubbles the
  // event is due from B cycles later on (its latest cycle is not checked, see final_read).
  function void sample_tx();
    cnt_evt_t e;
    e = vif.evt_tx;
    foreach (evt_q[p]) begin
      if (evt_q[p].size() > 0 && evt_q[p][0].hi < vif.cyc) begin
        error($sformatf(
              "%s: no o_evt_tx from %0d to %0d cycles after its final read",
              evt_q[p][0].f.str(),
              evt_q[p][0].lo - evt_q[p][0].f.t_rd_last,
              evt_q[p][0].hi - evt_q[p][0].f.t_rd_last
              ));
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
                "%s: o_evt_tx %0d cycles after its final read (%0d to %0d), bytes %0d, %s %0d",
                f.str(),
                vif.cyc - f.t_rd_last,
                x.lo - f.t_rd_last,
                x.hi - f.t_rd_last,
                e.bytes,
                "expected",
                f.stream_len()
                ));
        end
        if (f.nbub == 0) begin
          n_evt_exact++;
          if (vif.cyc != x.lo) error($sformatf("%s: o_evt_tx not at its exact cycle", f.str()));
        end
        n_evt_tx++;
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
    if (e.vld) begin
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
        n_lost++;
        continue;
      end
      error($sformatf(
            "port %0d: %s: %s, tuser %0d (expected %0d)", p, f.str(), diff(got, want), user, f.bad
            ));
      void'(exp[p].pop_front());
      return;
    end
    void'(exp[p].pop_front());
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
    return n + drop_exp.size();
  endfunction

  // End of a run: what is left may only be discarded or lost.
  function void final_check();
    foreach (exp[p]) begin
      foreach (exp[p][i]) begin
        if (exp[p][i].loaded && exp[p][i].discard) continue;
        if (lost_ok(exp[p][i])) begin
          n_lost++;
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
    foreach (evt_q[p]) begin
      if (evt_q[p].size() != 0) begin
        error($sformatf("port %0d: %0d transmit events never came", p, evt_q[p].size()));
      end
    end
  endfunction
endclass : ita_ped_sb
