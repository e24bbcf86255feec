// ita_obs_test_deferred: accesses that meet a deferred event on their own counter entry
// (chapter "Observability unit", Hazards: slots, the access and the deferred
// event of its cycle). Each scenario picks a table, its bank (both drop banks for the
// drop-reason table) and an entry E, starts from a gap that leaves no deferred event, keeps
// the bank busy with an event in every cycle (never on E unless the scenario says so, never
// on a flagged entry) and forces these patterns, each access checked exactly (issue cycle
// from the slot rules, value = the model's total before the issue cycle):
//   claim on E      an access to E, or to another entry F, claims the cycle whose event is
//                   on E: an access to E reads E without that event, which is deferred (E
//                   flagged, in one or both drop banks); optionally an event on E in the
//                   next cycle (claim, then event);
//   then one of     an access to E with the bank quiet (issues in cycle 1, takes E's deferred
//                   event along); under the burst (claims another event, takes E's along);
//                   with an event on flagged E in the cycle it would claim (that event takes
//                   the deferred one, the claim moves one cycle); event on E, access to E in
//                   the next cycle (quiet: cycles 0 and 1; busy: cycles 16 and 17); access to
//                   E, event on E in the next cycle (quiet: cycles 1 and 2; busy: 17 and 18);
//                   an access to another entry first, E still flagged afterwards;
//   and             after a gap, a quiet read of E.
// Reads clear at random. The run ends with the exact final check of every entry and a check
// that every pattern was reached (counted by the slot model). +scenarios=N
class ita_obs_test_deferred extends ita_obs_test_base;
  int unsigned scenarios = 60;

  // Scenario state read by pick()
  bit quiet = 1'b1;  // no event on any source
  bit busy = 1'b0;  // the scenario's banks have an event in every cycle
  bit sc_bank[7];  // banks of the scenario's table
  bit force_bank[7];  // banks that take the forced events
  int unsigned ent_e;  // entry E within its banks
  int forced[longint];  // cycle -> forced entry of force_bank (-1: no event)
  longint quiet_from = -1;  // from this cycle on, the scenario's banks are quiet

  int unsigned n_var[9];
  int unsigned n_claim_other = 0;  // claims on E by an access to another entry

  function new(virtual ita_tb_obs_if vif, int unsigned nports_all, int unsigned nq);
    super.new(vif, nports_all, nq);
    name = "deferred";
    sm   = new(nports_all, nq);
    void'($value$plusargs("scenarios=%d", scenarios));
    foreach (n_var[i]) n_var[i] = 0;
  endfunction

  // A random entry of bank s that is not flagged and is not E (any unflagged one if none).
  function int unsigned free_entry(int s);
    int unsigned c[$];
    for (int i = 0; i < int'(m.depth[s]); i++) begin
      if (!sm.flag[s][i] && i != int'(ent_e)) c.push_back(i);
    end
    if (c.size() == 0) begin
      for (int i = 0; i < int'(m.depth[s]); i++) if (!sm.flag[s][i]) c.push_back(i);
    end
    if (c.size() == 0) return $urandom % m.depth[s];
    return c[$urandom%c.size()];
  endfunction

  virtual function bit pick(int s, output int unsigned idx, output int unsigned nb);
    longint t;
    t = vif.cyc;
    if (quiet || !vif.rst_n) return 1'b0;
    if (!sc_bank[s]) return super.pick(s, idx, nb);  // background traffic
    nb = rand_bytes();
    if (force_bank[s] && forced.exists(t)) begin
      if (forced[t] < 0) return 1'b0;
      idx = forced[t];
      return 1'b1;
    end
    if (quiet_from >= 0 && t >= quiet_from) return 1'b0;
    if (!busy) return 1'b0;
    idx = free_entry(s);
    return 1'b1;
  endfunction

  // Table index of entry e of the scenario's banks.
  function int unsigned index_of(int t, int bank, int unsigned e);
    case (t)
      0: return {(bank == 1) ? 1'b1 : 1'b0, 4'(e)};
      1: return {2'(bank - 2), 7'(e)};
      default: return e;
    endcase
  endfunction

  task automatic gap(int n);
    quiet = 1'b1;
    busy  = 1'b0;
    repeat (n) nedge();
    quiet = 1'b0;
  endtask

  task automatic scenario();
    int t;
    int bank;
    int unsigned idx_e;
    int unsigned var_k;
    longint c0;
    int lat;
    int unsigned v;
    t = $urandom % 3;
    foreach (sc_bank[b]) begin
      sc_bank[b]    = 1'b0;
      force_bank[b] = 1'b0;
    end
    case (t)
      0: bank = $urandom % 2;
      1: bank = 2 + $urandom % 3;
      default: bank = 5;
    endcase
    sc_bank[bank] = 1'b1;
    force_bank[bank] = 1'b1;
    if (t == 2) begin
      sc_bank[6] = 1'b1;
      case ($urandom % 3)
        0: force_bank[5] = 1'b1;
        1: begin
          force_bank[5] = 1'b0;
          force_bank[6] = 1'b1;
        end
        default: force_bank[6] = 1'b1;
      endcase
    end
    ent_e = $urandom % m.depth[bank];
    idx_e = index_of(t, bank, ent_e);
    var_k = $urandom % 9;
    n_var[var_k]++;
    forced.delete();
    quiet_from = -1;
    phase(100);  // background densities of the other sources
    gap(80);  // no deferred event left (a run of V + 2 idle cycles)
    busy = 1'b1;
    repeat (4 + $urandom % 8) nedge();
    // Claim on E: the event of cycle 17 is on E; the claiming access reads E itself or
    // another entry F
    c0 = vif.cyc + 3;
    forced[c0+17] = ent_e;
    if (var_k == 8) forced[c0+18] = ent_e;  // claim, then event on E
    if ($urandom % 2) begin
      access_exact(t, idx_e, 1'($urandom), c0, lat, v);
    end else begin
      int unsigned f;
      f = (ent_e + 1 + $urandom % (m.depth[bank] - 1)) % m.depth[bank];
      access_exact(t, index_of(t, bank, f), 1'($urandom), c0, lat, v);
      n_claim_other++;
    end
    check(sm.acc_issue == c0 + 17, "claim on E: the access did not claim cycle 17");
    forced.delete();
    // Then
    c0 = vif.cyc + 3;
    case (var_k)
      0: quiet_from = c0 + 1;  // quiet: issue in cycle 1, E flagged
      1: ;  // busy: claims another entry's event
      2: forced[c0+17] = ent_e;  // event on flagged E in the claim cycle
      3: begin  // event on E in cycle 0, access issues in cycle 1
        forced[c0] = ent_e;
        quiet_from = c0 + 1;
      end
      4: forced[c0+16] = ent_e;  // event on E in cycle 16, claim in 17
      5: begin  // access in cycle 1, event on E in cycle 2
        quiet_from   = c0 + 1;
        forced[c0+2] = ent_e;
      end
      6: forced[c0+18] = ent_e;  // claim in 17, event on E in 18
      7: begin  // another entry first (E stays flagged), then E quiet
        int unsigned other;
        other = (ent_e + 1 + $urandom % (m.depth[bank] - 1)) % m.depth[bank];
        access_exact(t, index_of(t, bank, other), 1'($urandom), c0, lat, v);
        c0 = vif.cyc + 3;
        quiet_from = c0 + 1;
      end
      default: ;
    endcase
    if (var_k != 8) access_exact(t, idx_e, 1'($urandom), c0, lat, v);
    forced.delete();
    quiet_from = -1;
    repeat (2 + $urandom % 6) nedge();
    // A quiet read of E after a gap
    gap(80);
    access_exact(t, idx_e, 1'($urandom), vif.cyc + 2, lat, v);
    check(lat == 8, $sformatf("quiet read of E answered in cycle %0d, not 8", lat));
  endtask

  virtual task body();
    wait_init();
    evt_on = 1'b1;
    quiet  = 1'b0;
    for (int i = 0; i < int'(scenarios); i++) scenario();
    quiet = 1'b1;
    final_check();
    $display("%s: slot model: %0d events deferred, %0d of them on the access's own entry", name,
             sm.n_defer, sm.n_claim_own);
    $display("%s: %0d accesses took their own entry's deferred event, %0d events took one", name,
             sm.n_own_flag, sm.n_evt_took);
    $display("%s: on a flagged entry: %0d event then access, %0d access then event", name,
             sm.n_evt_acc, sm.n_acc_evt);
    $display("%s: %0d claims then event on that entry, %0d accesses not predicted", name,
             sm.n_claim_evt, sm.n_unsure);
    $display("%s: variants %p", name, n_var);
    $display("%s: %0d of the claims on E by an access to another entry", name, n_claim_other);
    check(sm.n_claim_own >= scenarios / 4 && n_claim_other >= scenarios / 4,
          "too few claims of an event on the access's own entry or on another entry");
    check(sm.n_own_flag >= scenarios / 4, "too few accesses that found their own entry flagged");
    check(sm.n_evt_acc >= 2 && sm.n_acc_evt >= 2 && sm.n_claim_evt >= 2,
          "an event/access order on a flagged entry was not reached");
    foreach (n_var[i]) check(n_var[i] > 0, $sformatf("variant %0d not run", i));
    check(sm.n_unsure == 0, "an exact access whose slot could not be predicted");
  endtask
endclass : ita_obs_test_deferred
