// ita_mdl_learn: hardware learning and aging of the exact-match engine as its chapter defines
// them ("Learning", "Aging", "Maintenance slots and their ordering"), in the model's terms.
//
// A frame whose source lookup misses, or hits a dynamic entry of another port, on a lookup
// with learning enabled (the resolver's fold of the VLAN's and the ingress port's enables),
// with learning in hardware or notify mode and a unicast source address, makes a learn event.
// In hardware mode the learn engine re-checks the key and inserts a dynamic entry into the
// first free way of its bucket of hash 0, then of hash 1, then the first free CAM slot (else a
// learn failure), or rewrites the port of a dynamic entry (a move); a static entry never
// moves. The chapter gives the engine's work no fixed cycle: the entry write executes at the
// earliest nine cycles after the lookup that made the event (queue entry at t+4, the slot at
// t+5 at the earliest, its write four cycles later) and, in this model, at the latest
// LEARN_BOUND cycles after it (the runs keep the learn queue short: a few new stations at a
// time, so a generous bound holds); a lookup in between may or may not see it, and the
// model predicts such a frame either way (ita_mdl_tables, uncertain writes).
//
// Aging: a dynamic entry that no source lookup hits is removed between one and two sweep
// times after its last hit or learn, or after aging was enabled if that is later (the
// chapter's "Aging time"), a sweep time being (8 * buckets + CAM slots) * AGE_PERIOD cycles;
// the model adds AGE_SLACK cycles for the waits of due visits for a slot and LEARN_BOUND for
// a learn write later than its lookup. A lookup in that window may or may not see the entry.
// A source hit inside the window (the entry may be gone, and relearned) is not modelled: the
// runs send nothing from a station once it is left to age.
class ita_mdl_learn;
  localparam longint unsigned LEARN_MIN = 9;
  localparam longint unsigned LEARN_BOUND = 2000;
  localparam longint unsigned AGE_SLACK = 2000;
  typedef enum int unsigned {
    LM_OFF    = 0,
    LM_HW     = 1,
    LM_NOTIFY = 2
  } mode_e;

  ita_mdl_cfg      cfg;
  ita_mdl_tables   tbl;
  mode_e           mode;
  bit              age_en;
  longint unsigned age_period;
  longint unsigned age_from;  // cycle in which aging was enabled (its configuration write)
  bit              port_learn[int unsigned];  // per ingress port (resolver port table)
  // Events the model predicted, by kind (ita_pkg::em_evt_e)
  longint unsigned evt_count[int unsigned];
  // Entries the model's learn engine wrote (dynamic), with the cycle of their last source hit
  // or learn as the model knows it
  longint unsigned last_hit[bit                                                             [59:0]];

  function new(ita_mdl_cfg c, ita_mdl_tables t);
    cfg = c;
    tbl = t;
    reset();
  endfunction

  function void reset();
    mode       = LM_OFF;
    age_en     = 1'b0;
    age_period = 0;
    age_from   = 0;
    evt_count.delete();
    last_hit.delete();
    for (int unsigned p = 0; p <= cfg.nports; p++) port_learn[p] = 1'b1;
  endfunction

  // A maintenance slot is never issued in two consecutive cycles (the chapter's
  // "Maintenance slots and their ordering"), so a visit comes every second cycle at the most:
  // the sweep time takes AGE_PERIOD as at least 2.
  function longint unsigned sweep_cycles();
    longint unsigned p;
    p = (age_period < 2) ? 2 : age_period;
    return (8 * cfg.mac_buckets + cfg.mac_cam) * p;
  endfunction

  local function void count(ita_pkg::em_evt_e e);
    if (!evt_count.exists(e)) evt_count[e] = 0;
    evt_count[e]++;
  endfunction

  // Whether the source lookup of a frame makes a learn event: learn is the resolver's fold of
  // the enables, hit and e the source result (as the lookup saw it), port the ingress port.
  function bit is_event(bit learn, bit [47:0] sa, bit hit, ita_pkg::em_entry_t e,
                        int unsigned port);
    if (!learn || mode == LM_OFF) return 1'b0;
    if (sa[40]) return 1'b0;
    if (!hit) return 1'b1;
    if (e.is_static) return 1'b0;
    return !(e.dest.kind == ita_pkg::EMD_PORT && int'(e.dest.index) == port);
  endfunction

  // A learn event of the source key {vid, sa} from port, made by a lookup in cycle lkp (events
  // are given in lookup order). Hardware mode: the re-check against the table as the model
  // holds it after every earlier event, and the write it makes, logged as uncertain between
  // lkp + LEARN_MIN and lkp + LEARN_BOUND.
  function void event_(int unsigned vid, bit [47:0] sa, int unsigned port, longint unsigned lkp);
    bit [59:0] k;
    ita_pkg::em_entry_t e;
    if (mode != LM_HW) return;
    k = ita_mdl_tables::mac_key(vid, sa);
    if (tbl.mac.exists(k) && tbl.mac[k].valid) begin
      e = tbl.mac[k];
      if (e.is_static || (e.dest.kind == ita_pkg::EMD_PORT && int'(e.dest.index) == port)) begin
        count(ita_pkg::EMEV_LEARN_DUP);
        if (!e.is_static) last_hit[k] = lkp;
        return;
      end
      e.dest.kind  = ita_pkg::EMD_PORT;
      e.dest.index = 10'(port);
      tbl.log_mac_range(e, lkp + LEARN_MIN, lkp + LEARN_BOUND);
      last_hit[k] = lkp;
      count(ita_pkg::EMEV_LEARN_MOVE);
      return;
    end
    if (!tbl.place_learn(k)) begin
      count(ita_pkg::EMEV_LEARN_FAIL);
      return;
    end
    e = '0;
    e.valid = 1'b1;
    e.key.vid = 12'(vid);
    e.key.mac = sa;
    e.dest.kind = ita_pkg::EMD_PORT;
    e.dest.index = 10'(port);
    tbl.log_mac_range(e, lkp + LEARN_MIN, lkp + LEARN_BOUND);
    last_hit[k] = lkp;
    count(ita_pkg::EMEV_LEARN_INSERT);
  endfunction

  // A source lookup in cycle lkp hit the dynamic entry of key k (its hit bit is set).
  function void hit(bit [59:0] k, longint unsigned lkp);
    if (last_hit.exists(k) && lkp > last_hit[k]) last_hit[k] = lkp;
  endfunction

  // Aging up to view cycle c: a dynamic entry of the model's learn engine whose last hit is
  // more than one sweep time back may be gone; more than two sweep times plus the slack back,
  // it is gone (logged as an uncertain removal over that window, once).
  function void age(longint unsigned c);
    bit [59:0] gone[$];
    if (!age_en) return;
    foreach (last_hit[k]) begin
      longint unsigned lo;
      longint unsigned hi;
      ita_pkg::em_entry_t z;
      lo = ((last_hit[k] > age_from) ? last_hit[k] : age_from) + sweep_cycles();
      hi = lo + sweep_cycles() + AGE_SLACK + LEARN_BOUND;
      if (c < lo) continue;
      z = '0;
      z.key.vid = k[59:48];
      z.key.mac = k[47:0];
      tbl.log_mac_range(z, lo, hi);
      tbl.unplace(k);
      count(ita_pkg::EMEV_AGE_OUT);
      gone.push_back(k);
    end
    foreach (gone[i]) last_hit.delete(gone[i]);
  endfunction
endclass : ita_mdl_learn
