// ita_em_model: reference model of the exact-match table for the EM testbench.
//
// Holds every entry of hash table 0, hash table 1 and the CAM and every hit bit, as the
// specification chapter "Exact-match engine" defines them, with a log of the recent changes
// and the cycle each was executed in. state_at(m) views the table as it stood after every
// write executed in cycle m or earlier (a change logged for a later cycle is undone on the
// fly), which is what the ordering rule needs:
//   a lookup presented in cycle t returns the result for the table after cycle t+2;
//   a read served in cycle c returns the entry and hit bit after cycle c-1.
// Lookup priority: table 0 (bucket h0), then table 1 (bucket h1), then the CAM; lowest way
// or slot first; a miss is all zero.
class ita_em_model;
  typedef struct {
    longint      cyc;     // cycle the change was executed in
    int unsigned flat;    // flat location (see flat())
    bit          is_hit;  // hit bit (1) or entry (0)
    int unsigned src;     // who wrote it (ita_em_env SRC_*)
    em_entry_t   old_e;
    bit          old_h;
  } chg_t;

  int unsigned nb;  // buckets per table
  int unsigned bw;  // bucket index width
  int unsigned ncam;
  int unsigned nports;
  int unsigned ngroups;
  em_entry_t ent[];
  bit hitb[];
  longint last_set[];  // cycle the hit bit was last set (-1: not since reset)
  chg_t log[$];
  longint log_last = -1;  // newest cycle in the log
  int unsigned nvalid[3];  // valid entries per table now

  function new(int unsigned nb, int unsigned ncam, int unsigned nports, int unsigned ngroups);
    this.nb = nb;
    this.ncam = ncam;
    this.nports = nports;
    this.ngroups = ngroups;
    bw = 0;
    while ((1 << bw) < nb) bw++;
    if (bw == 0) bw = 1;
    ent = new[8 * nb + ncam];
    hitb = new[8 * nb + ncam];
    last_set = new[8 * nb + ncam];
    reset();
  endfunction

  function void reset();
    foreach (ent[i]) ent[i] = '0;
    foreach (hitb[i]) hitb[i] = 1'b0;
    foreach (last_set[i]) last_set[i] = -1;
    log.delete();
    log_last = -1;
    nvalid   = '{0, 0, 0};
  endfunction

  // Location of (table, index): table 0 and 1 index {bucket, way}, table 2 = CAM slot.
  function int unsigned flat(int unsigned tbl, int unsigned idx);
    return (tbl == 2) ? (8 * nb + idx) : (tbl * 4 * nb + idx);
  endfunction

  function int unsigned depth(int unsigned tbl);
    return (tbl == 2) ? ncam : 4 * nb;
  endfunction

  function int unsigned bucket(int unsigned tbl, em_key_t key);
    return ita_em_hash::bucket(tbl, key, bw);
  endfunction

  // A destination the resolver can act on (chapter "Table access", responses).
  function bit dest_ok(em_dest_t d);
    case (d.kind)
      EMD_PORT:  return int'(d.index) <= int'(nports);
      EMD_GROUP: return int'(d.index) < int'(ngroups);
      default:   return 1'b1;
    endcase
  endfunction

  function void write(longint cyc, int unsigned tbl, int unsigned idx, em_entry_t e,
                      int unsigned src);
    chg_t c;
    int unsigned f;
    f = flat(tbl, idx);
    c.cyc = cyc;
    c.flat = f;
    c.is_hit = 1'b0;
    c.src = src;
    c.old_e = ent[f];
    c.old_h = hitb[f];
    log_put(c);
    if (ent[f].valid) nvalid[tbl]--;
    if (e.valid) nvalid[tbl]++;
    // Only the low index bits that a port id or a group index needs are stored (chapter
    // "Table access", entry layout); the bits above read 0.
    e.dest.index &= GROUP_W'((1 << dest_idx_bits()) - 1);
    ent[f] = e;
  endfunction

  // Stored bits of dest.index: enough for a port id up to the CPU port and a group index.
  function int unsigned dest_idx_bits();
    int unsigned n;
    int unsigned b;
    n = (nports + 1 > ngroups) ? nports + 1 : ngroups;
    b = 1;
    while ((1 << b) < n) b++;
    return b;
  endfunction

  function void set_hit(longint cyc, int unsigned tbl, int unsigned idx, bit v, int unsigned src);
    chg_t c;
    int unsigned f;
    f = flat(tbl, idx);
    c.cyc = cyc;
    c.flat = f;
    c.is_hit = 1'b1;
    c.src = src;
    c.old_e = ent[f];
    c.old_h = hitb[f];
    log_put(c);
    hitb[f] = v;
    if (v) last_set[f] = cyc;
  endfunction

  // Changes are logged in cycle order; one executed earlier than the newest logged (a write
  // of the learn engine or the sweeper, known from its event five cycles after its slot, or
  // a table-access write known from its response two cycles after it executed) goes before
  // the newer ones. Changes of one location always arrive in the order they executed (the
  // bench's step order makes sure); a change that would break this is a bench error.
  int unsigned n_order_err = 0;

  function void log_put(chg_t c);
    int i;
    i = log.size();
    while (i > 0 && log[i-1].cyc > c.cyc) begin
      if (log[i-1].flat == c.flat && log[i-1].is_hit == c.is_hit) n_order_err++;
      i--;
    end
    log.insert(i, c);
    if (c.cyc > log_last) log_last = c.cyc;
  endfunction

  function void prune(longint now);
    while (log.size() > 0 && log[0].cyc < now - 24) void'(log.pop_front());
  endfunction

  function em_entry_t entry_at(int unsigned tbl, int unsigned idx, longint m);
    em_entry_t   e;
    int unsigned f;
    f = flat(tbl, idx);
    e = ent[f];
    if (log_last > m) begin
      for (int i = log.size() - 1; i >= 0; i--) begin
        if (log[i].cyc <= m) break;
        if (!log[i].is_hit && log[i].flat == f) e = log[i].old_e;
      end
    end
    return e;
  endfunction

  function bit hit_at(int unsigned tbl, int unsigned idx, longint m);
    bit h;
    int unsigned f;
    f = flat(tbl, idx);
    h = hitb[f];
    if (log_last > m) begin
      for (int i = log.size() - 1; i >= 0; i--) begin
        if (log[i].cyc <= m) break;
        if (log[i].is_hit && log[i].flat == f) h = log[i].old_h;
      end
    end
    return h;
  endfunction

  function em_result_t lookup_at(em_key_t key, longint m);
    em_result_t  r;
    em_entry_t   e;
    int unsigned b;
    r = '0;
    for (int unsigned t = 0; t < 2; t++) begin
      b = bucket(t, key);
      for (int unsigned w = 0; w < 4; w++) begin
        e = entry_at(t, 4 * b + w, m);
        if (e.valid && e.key == key) begin
          r.hit = 1'b1;
          r.dest = e.dest;
          r.is_static = e.is_static;
          r.mirror = e.mirror;
          r.copy_cpu = e.copy_cpu;
          r.where = 2'(t);
          r.loc = 16'(4 * b + w);
          return r;
        end
      end
    end
    for (int unsigned s = 0; s < ncam; s++) begin
      e = entry_at(2, s, m);
      if (e.valid && e.key == key) begin
        r.hit = 1'b1;
        r.dest = e.dest;
        r.is_static = e.is_static;
        r.mirror = e.mirror;
        r.copy_cpu = e.copy_cpu;
        r.where = 2'd2;
        r.loc = 16'(s);
        return r;
      end
    end
    return r;
  endfunction

  // Table-access read data of a location as of cycle m: em_entry_t zero-extended, hit bit in
  // bit 127.
  function logic [127:0] rdata_at(int unsigned tbl, int unsigned idx, longint m);
    logic [127:0] d;
    d = '0;
    d[75:0] = entry_at(tbl, idx, m);
    d[127] = hit_at(tbl, idx, m);
    return d;
  endfunction

  // Entry writes executed in cycle m that touch the buckets of key or the CAM (for coverage).
  function bit find_write(longint m, em_key_t key, output int unsigned src,
                          output int unsigned tbl);
    int unsigned b0;
    int unsigned b1;
    b0 = bucket(0, key);
    b1 = bucket(1, key);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].cyc < m) break;
      if (log[i].cyc == m && !log[i].is_hit) begin
        int unsigned f;
        f   = log[i].flat;
        src = log[i].src;
        if (f >= 8 * nb) begin
          tbl = 2;
          return 1'b1;
        end
        if (f >= 4 * nb && (f - 4 * nb) / 4 == b1) begin
          tbl = 1;
          return 1'b1;
        end
        if (f < 4 * nb && f / 4 == b0) begin
          tbl = 0;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Where the learn engine puts a new key, the table as of cycle m (chapter "Learning"): the
  // lowest invalid way of bucket h0 of table 0, else of bucket h1 of table 1, else the lowest
  // invalid CAM slot. Returns 0 when there is none.
  function bit learn_place(em_key_t key, longint m, output int unsigned tbl,
                           output int unsigned idx);
    int unsigned b;
    for (int unsigned t = 0; t < 2; t++) begin
      b = bucket(t, key);
      for (int unsigned w = 0; w < 4; w++) begin
        if (!entry_at(t, 4 * b + w, m).valid) begin
          tbl = t;
          idx = 4 * b + w;
          return 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < ncam; s++) begin
      if (!entry_at(2, s, m).valid) begin
        tbl = 2;
        idx = s;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Location (tbl, idx) of flat index f.
  function void unflat(int unsigned f, output int unsigned tbl, output int unsigned idx);
    if (f >= 8 * nb) begin
      tbl = 2;
      idx = f - 8 * nb;
    end else begin
      tbl = f / (4 * nb);
      idx = f % (4 * nb);
    end
  endfunction

  function bit any_write_after(longint m);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].cyc <= m) return 1'b0;
      if (!log[i].is_hit) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass : ita_em_model
