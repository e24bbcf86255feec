// ita_obs_bank_model: expected counters of all twelve counter banks of the observability
// unit, written from the chapter "Observability unit" (Function, Tables, Snapshot, Latency
// histograms and watermarks). Per bank and entry the model keeps the running totals of
// packets and bytes and the cycle of each change, so that a value can be asked for as it
// stood after any cycle: a live read is checked against the window between its request and
// its answer, a snapshot read against the snapshot cycle exactly. Clears are kept per table
// entry (what reads with clear returned), as the drop-reason table clears two banks at once.
// The histogram's bin rule (count of the edges at or below the latency) is here too, with the
// edges the test has written.
class ita_obs_bank_model;
  localparam int NB = 12;  // banks, in the chapter's order (BANK_RX .. BANK_HIST)
  localparam int BANK_HIST = 11;
  localparam int NBINS = 8;

  int unsigned depth[NB];
  int unsigned nports_all;
  int unsigned nq;
  int unsigned nqueues;  // queues per port

  typedef struct {
    longint          cyc;
    longint unsigned pkts;
    longint unsigned bytes;
  } point_t;
  point_t pts[NB][int][$];  // per bank and entry: totals after each change, cycles ascending
  longint unsigned clr_p[longint];  // per table entry key: packets taken out by clears
  longint unsigned clr_b[longint];

  // Histogram bin edges E0 to E6 as written (reset 8 << i)
  logic [31:0] edges[7];

  function new(int unsigned nports_all, int unsigned nqueues);
    this.nports_all = nports_all;
    this.nqueues    = nqueues;
    this.nq         = nports_all * nqueues;
    depth           = '{nports_all, nports_all, nq, nq, nq, 32, 32, nq, nq, 32, 8, nq * NBINS};
    zero();
  endfunction

  // Reset: every counter, every clear and the edges back to their reset values.
  function void zero();
    for (int b = 0; b < NB; b++) pts[b].delete();
    clr_p.delete();
    clr_b.delete();
    for (int e = 0; e < 7; e++) edges[e] = 32'd8 << e;
  endfunction

  // Bank b counts an event of np packets and nb bytes on entry idx in cycle cyc. The cycles
  // of one entry's events must come in ascending order.
  function void count(int b, int idx, longint unsigned np, longint unsigned nb, longint cyc);
    point_t p;
    p.cyc = cyc;
    if (pts[b].exists(idx) && pts[b][idx].size() != 0) begin
      p.pkts  = pts[b][idx][$].pkts + np;
      p.bytes = pts[b][idx][$].bytes + nb;
      if (pts[b][idx][$].cyc > cyc) $fatal(1, "ita_obs_bank_model: events out of order");
    end else begin
      p.pkts  = np;
      p.bytes = nb;
    end
    pts[b][idx].push_back(p);
  endfunction

  // Totals of bank b entry idx after the events of every cycle up to and including cyc.
  function void total(int b, int idx, longint cyc, output longint unsigned p,
                      output longint unsigned by);
    int lo;
    int hi;
    p  = 0;
    by = 0;
    if (!pts[b].exists(idx)) return;
    // Last point with a cycle at or below cyc (binary search)
    lo = 0;
    hi = pts[b][idx].size() - 1;
    if (hi < 0 || pts[b][idx][0].cyc > cyc) return;
    while (lo < hi) begin
      int mid;
      mid = (lo + hi + 1) / 2;
      if (pts[b][idx][mid].cyc <= cyc) lo = mid;
      else hi = mid - 1;
    end
    p  = pts[b][idx][lo].pkts;
    by = pts[b][idx][lo].bytes;
  endfunction

  // The cycles in (c0, c1] in which a bank of the entry changed.
  function void changes(int b, int idx, longint c0, longint c1, ref longint cs[$]);
    if (!pts[b].exists(idx)) return;
    foreach (pts[b][idx][k]) begin
      if (pts[b][idx][k].cyc > c0 && pts[b][idx][k].cyc <= c1) cs.push_back(pts[b][idx][k].cyc);
    end
  endfunction

  // The banks and the entry behind a counter table index (SNAP bit ignored): the chapter's
  // table of banks and index layouts. Returns 0 for an index outside the layout or range.
  // nobytes: the table reads bytes as zero (TBL_OBS_EM_CNT, TBL_OBS_HIST).
  function bit banks_of(logic [7:0] tbl, int unsigned index, output int b0, output int b1,
                        output int idx, output bit nobytes);
    int unsigned ix;
    ix      = index & 32'hFFFF;
    b1      = -1;
    b0      = -1;
    idx     = 0;
    nobytes = 1'b0;
    if ((index >> 17) != 0) return 1'b0;
    case (tbl)
      8'h90: begin
        if ((ix >> 5) != 0 || (ix & 15) >= nports_all) return 1'b0;
        b0  = ((ix >> 4) & 1) ? 1 : 0;
        idx = ix & 15;
      end
      8'h91: begin
        if ((ix >> 9) != 0 || (ix & 127) >= nq || (ix >> 7) > 2) return 1'b0;
        b0  = 2 + (ix >> 7);
        idx = ix & 127;
      end
      8'h92: begin
        if ((ix >> 5) != 0) return 1'b0;
        b0  = 5;
        b1  = 6;
        idx = ix;
      end
      8'h93: begin
        if ((ix >> 9) != 0 || (ix & 127) >= nq || (ix >> 7) > 1) return 1'b0;
        b0  = 7 + (ix >> 7);
        idx = ix & 127;
      end
      8'h94: begin
        if ((ix >> 5) != 0) return 1'b0;
        b0  = 9;
        idx = ix;
      end
      8'h95: begin
        if ((ix >> 3) != 0) return 1'b0;
        b0      = 10;
        idx     = ix;
        nobytes = 1'b1;
      end
      8'h96: begin
        if ((ix >> 10) != 0 || (ix >> 3) >= nq) return 1'b0;
        b0      = 11;
        idx     = ix;
        nobytes = 1'b1;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function longint key(logic [7:0] tbl, int unsigned index);
    return (longint'(tbl) << 20) | longint'(index & 32'hFFFF);
  endfunction

  // Value of a table entry after cycle cyc, before the clears are taken out.
  function void table_total(logic [7:0] tbl, int unsigned index, longint cyc,
                            output longint unsigned p, output longint unsigned by);
    int b0;
    int b1;
    int idx;
    bit nob;
    longint unsigned p1;
    longint unsigned by1;
    p  = 0;
    by = 0;
    if (!banks_of(tbl, index, b0, b1, idx, nob)) return;
    total(b0, idx, cyc, p, by);
    if (b1 >= 0) begin
      total(b1, idx, cyc, p1, by1);
      p += p1;
      by += by1;
    end
    if (nob) by = 0;
  endfunction

  function longint unsigned cleared_p(logic [7:0] tbl, int unsigned index);
    longint k;
    k = key(tbl, index);
    return clr_p.exists(k) ? clr_p[k] : 0;
  endfunction

  function longint unsigned cleared_b(logic [7:0] tbl, int unsigned index);
    longint k;
    k = key(tbl, index);
    return clr_b.exists(k) ? clr_b[k] : 0;
  endfunction

  // A read with clear returned (p, by): that much is taken out of the entry.
  function void clear(logic [7:0] tbl, int unsigned index, longint unsigned p, longint unsigned by);
    longint k;
    k = key(tbl, index);
    clr_p[k] = cleared_p(tbl, index) + p;
    clr_b[k] = cleared_b(tbl, index) + by;
  endfunction

  // Histogram bin of a latency: the number of edges at or below it (chapter "Observability
  // unit", Latency histograms), whatever the order of the edges.
  function int bin_of(logic [31:0] lat);
    int n;
    n = 0;
    for (int e = 0; e < 7; e++) if (edges[e] <= lat) n++;
    return n;
  endfunction
endclass : ita_obs_bank_model
