// ita_obs_model: expected counters of the counter engine, from the chapter "Observability
// unit": per event source and index, 64-bit packets (one per event) and bytes
// (the event's bytes); the drop-reason table is the sum of the ingress and pipeline sources.
// hist() gives the total of an entry as it stood after a given cycle, so that a read can be
// checked against the window between its request and its answer. cleared() is what reads
// with clear have taken out (the value they returned).
class ita_obs_model;
  localparam int NSRC = 7;  // rx, tx, enq, deq, qdrop, drop_ing, drop_core

  int unsigned depth[NSRC];
  // Per source and entry: running totals, and the cycle of each change with the totals
  // after it (for the window checks).
  longint unsigned pkts[NSRC][256];
  longint unsigned bytes[NSRC][256];
  typedef struct {
    longint          cyc;
    longint unsigned pkts;
    longint unsigned bytes;
  } point_t;
  point_t hist_q[NSRC][256][$];
  longint unsigned clr_pkts[3][512];  // per table and index: taken out by clears
  longint unsigned clr_bytes[3][512];

  function new(int unsigned nports_all, int unsigned nq);
    depth = '{nports_all, nports_all, nq, nq, nq, 32, 32};
    zero();
  endfunction

  function void zero();
    for (int s = 0; s < NSRC; s++) begin
      for (int i = 0; i < 256; i++) begin
        pkts[s][i]  = 0;
        bytes[s][i] = 0;
        hist_q[s][i].delete();
      end
    end
    for (int t = 0; t < 3; t++) begin
      for (int i = 0; i < 512; i++) begin
        clr_pkts[t][i]  = 0;
        clr_bytes[t][i] = 0;
      end
    end
  endfunction

  // An event counted in cycle cyc.
  function void count(int s, int idx, int unsigned nbytes, longint cyc);
    point_t p;
    pkts[s][idx]++;
    bytes[s][idx] += nbytes;
    p.cyc   = cyc;
    p.pkts  = pkts[s][idx];
    p.bytes = bytes[s][idx];
    hist_q[s][idx].push_back(p);
    if (hist_q[s][idx].size() > 16384) void'(hist_q[s][idx].pop_front());
  endfunction

  // A value written straight into an entry (preload of a test), counted as events would be.
  function void preload(int s, int idx, longint unsigned p, longint unsigned b, longint cyc);
    point_t q;
    pkts[s][idx] += p;
    bytes[s][idx] += b;
    q.cyc   = cyc;
    q.pkts  = pkts[s][idx];
    q.bytes = bytes[s][idx];
    hist_q[s][idx].push_back(q);
  endfunction

  // Totals of one source entry after the events of cycles up to and including cyc.
  function void total_at(int s, int idx, longint cyc, output longint unsigned p,
                         output longint unsigned b);
    p = 0;
    b = 0;
    for (int k = hist_q[s][idx].size() - 1; k >= 0; k--) begin
      if (hist_q[s][idx][k].cyc <= cyc) begin
        p = hist_q[s][idx][k].pkts;
        b = hist_q[s][idx][k].bytes;
        return;
      end
    end
    // Older than the history kept: only possible for a window far in the past.
    if (hist_q[s][idx].size() != 0) begin
      p = hist_q[s][idx][0].pkts - 1;
      b = 0;
    end
  endfunction

  // Sources of a table entry (the drop table has two).
  function void sources(int tbl, int index, output int s0, output int s1, output int idx);
    s1 = -1;
    case (tbl)
      0: begin
        s0  = index[4] ? 1 : 0;
        idx = index[3:0];
      end
      1: begin
        s0  = 2 + index[8:7];
        idx = index[6:0];
      end
      default: begin
        s0  = 5;
        s1  = 6;
        idx = index[4:0];
      end
    endcase
  endfunction

  function void table_at(int tbl, int index, longint cyc, output longint unsigned p,
                         output longint unsigned b);
    int s0;
    int s1;
    int idx;
    longint unsigned p1;
    longint unsigned b1;
    sources(tbl, index, s0, s1, idx);
    total_at(s0, idx, cyc, p, b);
    if (s1 >= 0) begin
      total_at(s1, idx, cyc, p1, b1);
      p += p1;
      b += b1;
    end
  endfunction
endclass : ita_obs_model
