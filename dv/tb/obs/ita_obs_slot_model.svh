// ita_obs_slot_model: the slot rules of the counter banks as the chapter "Observability unit"
// states them (Hazards: slots, bounded claim; Pipeline and latency), written
// for the tests that need the exact cycle in which an access issues and the deferred events
// each bank holds. Per bank and cycle:
//   * an event takes the bank's RAM read port in its cycle (the cycle it is on the bus);
//   * an access reaches its banks in cycle 1 (cycle 0 = the request pulse) and takes a cycle
//     without an event; once it has waited CLAIM_WAIT (16) cycles it claims a cycle with an
//     event, unless that event finds its entry flagged; a drop-reason access issues in both
//     drop banks in one cycle, so it needs such a cycle in both;
//   * a claimed event is deferred: its entry's flag is set; the access clears the flag of its
//     own entry first (it takes that deferred event along; the new one is newer);
//   * every other operation on a flagged entry (its event) clears the flag;
//   * a drain may clear one flag in a cycle with neither event nor access issue; which one is
//     not fixed by the chapter, so the bank's flags become uncertain, until a run of V + 2
//     such cycles (V: flags at the start of the run), which leaves no flag.
// The issue cycle is predicted only while the banks of the access are certain. V of an access
// is the number of flags in its banks when it starts to claim (cycle 17), or at its issue if
// it issues earlier; the chapter's bound is an answer by cycle 24 + V, 7 cycles after the
// issue. Counters of the hazard patterns reached are kept for the tests' coverage checks.
class ita_obs_slot_model;
  localparam int NB = 7;
  localparam int CLAIM_WAIT = 16;  // chapter "Observability unit", Slots

  int unsigned depth[NB];
  bit flag[NB][256];
  bit unsure[NB];  // a drain may have cleared a flag not known here
  int unsigned idle_run[NB];

  // The access in progress (one at a time)
  bit acc_on = 1'b0;
  longint acc_c0;  // cycle of the request pulse
  bit acc_bank[NB];
  int unsigned acc_idx;  // entry within its banks
  bit acc_issued;
  longint acc_issue;  // cycle of the issue
  int unsigned acc_v;  // flags in its banks when it claims (or at the issue, if earlier)
  bit acc_sure;  // the banks' flags were certain from the request to the issue
  bit acc_took_own;  // the access found its own entry flagged

  // Last cycle per bank, for the consecutive-cycle patterns
  longint last_evt_cyc[NB];
  int unsigned last_evt_idx[NB];
  bit last_evt_took[NB];  // that event took a deferred event along
  longint last_iss_cyc[NB];
  int unsigned last_iss_idx[NB];
  bit last_iss_took[NB];  // that access took a deferred event of its own entry
  bit last_iss_def[NB];  // that access deferred an event
  int unsigned last_iss_def_idx[NB];

  // Patterns reached
  int unsigned n_defer = 0;  // events deferred by a claim
  int unsigned n_claim_own = 0;  // ... on the entry of the access itself
  int unsigned n_own_flag = 0;  // accesses that took the deferred event of their own entry
  int unsigned n_evt_took = 0;  // events that took a deferred event along
  int unsigned n_evt_acc = 0;  // event taking E's deferred event, access to E next cycle
  int unsigned n_acc_evt = 0;  // access taking E's deferred event, event on E next cycle
  int unsigned n_claim_evt = 0;  // claim deferring an event on E, event on E next cycle
  int unsigned n_unsure = 0;  // accesses whose issue cycle could not be predicted

  function new(int unsigned nports_all, int unsigned nq);
    depth = '{nports_all, nports_all, nq, nq, nq, 32, 32};
    reset();
  endfunction

  // Reset of the engine: no flag, no access.
  function void reset();
    for (int b = 0; b < NB; b++) begin
      for (int i = 0; i < 256; i++) flag[b][i] = 1'b0;
      unsure[b]       = 1'b0;
      idle_run[b]     = 0;
      last_evt_cyc[b] = -10;
      last_iss_cyc[b] = -10;
    end
    acc_on = 1'b0;
  endfunction

  function int unsigned nflags(int b);
    int unsigned n;
    n = 0;
    for (int i = 0; i < int'(depth[b]); i++) n += flag[b][i];
    return n;
  endfunction

  function bit certain(int b);
    return !unsure[b];
  endfunction

  // Banks and entry of a table access (tables 0 port, 1 queue, 2 drop reason).
  function void start(longint c0, int tbl, int unsigned index);
    foreach (acc_bank[b]) acc_bank[b] = 1'b0;
    case (tbl)
      0: begin
        if (index[4]) acc_bank[1] = 1'b1;
        else acc_bank[0] = 1'b1;
        acc_idx = index[3:0];
      end
      1: begin
        acc_bank[2+index[8:7]] = 1'b1;
        acc_idx = index[6:0];
      end
      default: begin
        acc_bank[5] = 1'b1;
        acc_bank[6] = 1'b1;
        acc_idx = index[4:0];
      end
    endcase
    acc_on       = 1'b1;
    acc_c0       = c0;
    acc_issued   = 1'b0;
    acc_issue    = -1;
    acc_v        = 0;
    acc_sure     = 1'b1;
    acc_took_own = 1'b0;
    for (int b = 0; b < NB; b++) if (acc_bank[b] && unsure[b]) acc_sure = 1'b0;
  endfunction

  function void finish();
    if (!acc_sure) n_unsure++;
    acc_on = 1'b0;
  endfunction

  // The access waits in its banks in cycle t (issued in no earlier cycle).
  function bit pending(longint t);
    return acc_on && !acc_issued && (t >= acc_c0 + 1);
  endfunction

  // Cycles the access has waited before cycle t (0 in cycle 1).
  function int waited(longint t);
    return int'(t - (acc_c0 + 1));
  endfunction

  function bit in_acc(int b);
    return acc_on && acc_bank[b];
  endfunction

  // One cycle: the events on the bus in cycle t (after the access requests of earlier cycles
  // have been registered with start()).
  function void step(longint t, cnt_evt_t e[7]);
    bit pend;
    bit go;
    int unsigned v;
    pend = pending(t);
    go   = pend;
    v    = 0;
    if (pend) begin
      for (int b = 0; b < NB; b++) begin
        if (!acc_bank[b]) continue;
        v += nflags(b);
        if (unsure[b]) acc_sure = 1'b0;
        if (e[b].vld && ((waited(t) < CLAIM_WAIT) || flag[b][e[b].idx])) go = 1'b0;
      end
      if (waited(t) == CLAIM_WAIT || (go && waited(t) < CLAIM_WAIT)) acc_v = v;
    end
    for (int b = 0; b < NB; b++) begin
      if (go && acc_bank[b]) begin
        bit took;
        took = flag[b][acc_idx];
        if (took) begin
          acc_took_own = 1'b1;
          n_own_flag++;
        end
        if (last_evt_cyc[b] == t - 1 && last_evt_idx[b] == acc_idx && last_evt_took[b]) n_evt_acc++;
        flag[b][acc_idx] = 1'b0;
        last_iss_cyc[b]  = t;
        last_iss_idx[b]  = acc_idx;
        last_iss_took[b] = took;
        last_iss_def[b]  = e[b].vld;
        if (e[b].vld) begin
          flag[b][e[b].idx] = 1'b1;
          n_defer++;
          if (e[b].idx == acc_idx) n_claim_own++;
          last_iss_def_idx[b] = e[b].idx;
        end
        idle_run[b] = 0;
      end else if (e[b].vld) begin
        bit took;
        took = flag[b][e[b].idx];
        if (took) n_evt_took++;
        if (last_iss_cyc[b] == t - 1) begin
          if (last_iss_idx[b] == e[b].idx && last_iss_took[b]) n_acc_evt++;
          if (last_iss_def[b] && last_iss_def_idx[b] == e[b].idx) n_claim_evt++;
        end
        flag[b][e[b].idx] = 1'b0;
        last_evt_cyc[b]   = t;
        last_evt_idx[b]   = e[b].idx;
        last_evt_took[b]  = took;
        idle_run[b]       = 0;
      end else begin
        // Neither event nor access issue: a drain may take one flag.
        if (nflags(b) != 0) unsure[b] = 1'b1;
        idle_run[b]++;
        if (unsure[b] && idle_run[b] >= nflags(b) + 2) begin
          for (int i = 0; i < 256; i++) flag[b][i] = 1'b0;
          unsure[b] = 1'b0;
        end
      end
    end
    if (go) begin
      acc_issued = 1'b1;
      acc_issue  = t;
    end
  endfunction
endclass : ita_obs_slot_model
