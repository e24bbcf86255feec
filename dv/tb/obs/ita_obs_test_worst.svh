// ita_obs_test_worst: the worst-case access latency of the chapter "Observability unit"
// (Pipeline and latency): under any event pattern at one event per cycle per
// source, an access is answered by cycle 24 + V, V = the deferred events in its bank (both
// drop banks for the drop-reason table) when it claims, and V is at most the bank depth (the
// chapter's table per table and configuration). For each table the test builds the pattern
// that flags as many entries as it can before an access:
//   fill     the bank busy in every cycle, events never on a flagged entry; depth - 1 reads of
//            one reserved entry U, each claiming cycle 17 of an event on a new entry (never U),
//            so that every entry but U holds a deferred event;
//   measure  a read whose waiting cycles 1 to 16 see events on U only (V = depth - 1 when it
//            starts to claim); from cycle 17 on, every event hits a flagged entry while one is
//            left, so the claim waits V cycles. For the drop-reason table: the two banks
//            blocked in the same cycles, or one after the other (V = 2 * 31);
//   gap      after a fill, a run of V + 2 cycles without events, then a read whose claim cycle
//            event is on the entry flagged last: the chapter says such a run leaves no flag, so
//            the read is answered in cycle 24.
// Every read is checked exactly (issue cycle from the slot rules, value), against 24 + V and
// against the table's figure; the worst latency and its V per table are printed.
class ita_obs_test_worst extends ita_obs_test_base;
  typedef enum {
    M_FILL,
    M_MEASURE,
    M_GAP
  } mode_e;

  bit quiet = 1'b1;
  bit sc_bank[7];
  mode_e mode = M_FILL;
  int unsigned ent_u;  // the reserved entry
  int order[2];  // measure, drop table: bank blocked first, then second (-1: both at once)
  int unsigned gap_idx[7];  // gap: entry of the claim cycle's event
  longint q_from = -1;  // gap: the scenario's banks have no event in cycles q_from..q_to-1
  longint q_to = -1;

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "worst";
    sm   = new(nports_all, nq);
  endfunction

  function int unsigned rand_unflagged(int s, bit not_u);
    int unsigned c[$];
    for (int i = 0; i < int'(m.depth[s]); i++) begin
      if (!sm.flag[s][i] && !(not_u && i == int'(ent_u))) c.push_back(i);
    end
    if (c.size() == 0) return $urandom % m.depth[s];
    return c[$urandom%c.size()];
  endfunction

  function int lowest_flagged(int s);
    for (int i = 0; i < int'(m.depth[s]); i++) if (sm.flag[s][i]) return i;
    return -1;
  endfunction

  // Whether bank s hits a flagged entry in this claim cycle of a measured read.
  function bit blocks(int s);
    if (sm.nflags(s) == 0) return 1'b0;
    if (order[0] < 0) return 1'b1;
    if (s == order[0]) return 1'b1;
    return sm.nflags(order[0]) == 0;
  endfunction

  virtual function bit pick(int s, output int unsigned idx, output int unsigned nb);
    longint t;
    bit claiming;
    t = vif.cyc;
    if (quiet || !vif.rst_n) return 1'b0;
    if (!sc_bank[s]) return super.pick(s, idx, nb);
    if (t >= q_from && t < q_to) return 1'b0;
    nb = rand_bytes();
    claiming = sm.pending(t) && sm.waited(t) >= sm.CLAIM_WAIT;
    case (mode)
      M_FILL:  idx = rand_unflagged(s, claiming);
      M_MEASURE: begin
        if (claiming && blocks(s)) idx = lowest_flagged(s);
        else idx = rand_unflagged(s, 1'b0);
      end
      default: idx = claiming ? gap_idx[s] : ent_u;
    endcase
    return 1'b1;
  endfunction

  function int unsigned index_of(int t, int bank, int unsigned e);
    case (t)
      0: return {(bank == 1) ? 1'b1 : 1'b0, 4'(e)};
      1: return {2'(bank - 2), 7'(e)};
      default: return e;
    endcase
  endfunction

  task automatic gap(int n);
    quiet = 1'b1;
    repeat (n) nedge();
    quiet = 1'b0;
  endtask

  // One round on table t: fill, then measure (or gap). order0: drop table, -1 both banks
  // at once, else the bank blocked first.
  task automatic round(int t, bit do_gap, int order0);
    int bank;
    int unsigned d;
    int unsigned idx_u;
    int lat;
    int unsigned v;
    int unsigned exp_v;
    string how;
    foreach (sc_bank[b]) sc_bank[b] = 1'b0;
    case (t)
      0: bank = $urandom % 2;
      1: bank = 2 + $urandom % 3;
      default: bank = 5;
    endcase
    sc_bank[bank] = 1'b1;
    if (t == 2) sc_bank[6] = 1'b1;
    d = m.depth[bank];
    ent_u = $urandom % d;
    idx_u = index_of(t, bank, ent_u);
    phase(100);
    gap(100);  // no deferred event left (a run of V + 2 idle cycles, V <= 72)
    for (int b = 0; b < 7; b++) begin
      if (sc_bank[b]) check(sm.nflags(b) == 0 && sm.certain(b), "flags left after the gap");
    end
    // Fill: every entry but U flagged
    mode = M_FILL;
    repeat (3) nedge();
    for (int k = 0; k < int'(d) - 1; k++) begin
      access_exact(t, idx_u, 1'($urandom), -1, lat, v);
      check(lat == CLAIM_ANSWER, $sformatf("fill read %0d answered in cycle %0d, not 24", k, lat));
    end
    for (int b = 0; b < 7; b++) begin
      if (sc_bank[b])
        check(sm.nflags(b) == d - 1, $sformatf(
              "bank %0d: %0d flags after the fill, expected %0d", b, sm.nflags(b), d - 1));
    end
    exp_v = (t == 2) ? 2 * (d - 1) : d - 1;
    if (!do_gap) begin
      int unsigned a;
      order[0] = order0;
      order[1] = (order0 == 5) ? 6 : 5;
      mode = M_MEASURE;
      a = $urandom % d;
      access_exact(t, index_of(t, bank, a), 1'($urandom), -1, lat, v);
      check(v == exp_v, $sformatf("measured read: V = %0d, expected %0d", v, exp_v));
      check(lat == CLAIM_ANSWER + ((t == 2 && order0 < 0) ? int'(d) - 1 : int'(exp_v)), $sformatf(
            "measured read answered in cycle %0d", lat));
      how = "";
      if (t == 2 && order0 < 0) how = ", both drop banks at once";
      if (t == 2 && order0 >= 0) how = $sformatf(", bank %0d blocked first", order0);
      $display("%s: table %0d (bank %0d%s): V = %0d, answer in cycle %0d, 24 + V = %0d", name, t,
               bank, how, v, lat, CLAIM_ANSWER + v);
      $display("%s: table %0d: chapter's figure %0d", name, t, table_bound(t));
    end else begin
      // A run of V + 2 idle cycles, then a claim on the entry flagged last (highest index)
      for (int b = 0; b < 7; b++) begin
        if (!sc_bank[b]) continue;
        gap_idx[b] = ent_u;
        for (int i = 0; i < int'(d); i++) if (sm.flag[b][i]) gap_idx[b] = i;
      end
      q_from = vif.cyc + 2;
      q_to   = q_from + d - 1 + 2;
      mode   = M_GAP;
      while (vif.cyc <= q_to) nedge();
      for (int b = 0; b < 7; b++) begin
        if (sc_bank[b]) check(sm.nflags(b) == 0 && sm.certain(b), "slot model: flags after V + 2");
      end
      access_exact(t, idx_u, 1'($urandom), q_to + 2, lat, v);
      check(lat == CLAIM_ANSWER, $sformatf(
            "read after a run of V + 2 idle cycles answered in cycle %0d, not 24", lat));
    end
  endtask

  virtual task body();
    wait_init();
    evt_on = 1'b1;
    quiet  = 1'b0;
    for (int rep = 0; rep < 2; rep++) begin
      round(0, 1'b0, -1);
      round(1, 1'b0, -1);
      round(2, 1'b0, (rep == 0) ? 5 : 6);
    end
    round(2, 1'b0, -1);
    for (int t = 0; t < 3; t++) round(t, 1'b1, -1);
    quiet = 1'b1;
    for (int t = 0; t < 3; t++) begin
      $display("%s: table %0d: worst answer in cycle %0d (V = %0d), chapter's bound %0d", name, t,
               worst_lat[t], worst_v[t], table_bound(t));
      check(worst_lat[t] > CLAIM_ANSWER, $sformatf("table %0d: no read waited past cycle 24", t));
    end
    final_check();
    check(sm.n_unsure == 0, "an exact access whose slot could not be predicted");
  endtask
endclass : ita_obs_test_worst
