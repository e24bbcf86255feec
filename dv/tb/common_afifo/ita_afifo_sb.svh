// ita_afifo_sb: scoreboard of the dual-clock FIFO test (model of ita_async_fifo's contract).
//
// The model holds the entries written since the last commit (PKT mode) and the committed
// entries in write order. A read must return a committed entry; the entries before it in
// the model may be skipped only if they were written before a reset (wiped by it) or written
// during a reset window (a writer that keeps writing through a reset: whether such an entry
// survives depends on when each side left reset, so it may be read or lost, but never out of
// order, twice or changed). An entry written before the last reset may be read only within
// `settle` ps of that reset's assertion (the read side enters reset at its next edge); after
// the reset window ends such entries are dropped from the model, so a later read of one is
// reported.
class ita_afifo_sb;
  typedef struct {
    logic [39:0] data;
    longint      wtime;
    bit          pre;    // written before the last reset
    bit          maybe;  // written during a reset window: may have been lost
  } entry_t;

  int unsigned depth;
  longint      settle;
  bit          pkt;
  entry_t      pend               [$];
  entry_t      q                  [$];
  longint      last_evt                = -1;
  int unsigned errors                  = 0;
  int unsigned n_write                 = 0;
  int unsigned n_commit                = 0;
  int unsigned n_rewind                = 0;
  int unsigned n_rewound               = 0;
  int unsigned n_read                  = 0;
  int unsigned n_read_pre              = 0;
  int unsigned n_lost_pre              = 0;
  int unsigned n_resets                = 0;
  int unsigned n_full                  = 0;  // write cycles with o_wfull or 2**AW entries unread
  int unsigned n_commit_with_write     = 0;
  int unsigned n_rewind_with_write     = 0;
  int unsigned n_write_maybe           = 0;  // written during a reset window
  int unsigned n_read_maybe            = 0;

  function new(int unsigned depth, longint settle);
    this.depth  = depth;
    this.settle = settle;
  endfunction

  function void set_pkt(bit p);
    pkt = p;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: ita_afifo_sb: %s", msg);
  endfunction

  // One write-clock edge: the write (if accepted) and the commit or rewind pulse.
  function void write_edge(bit wrote, logic [39:0] data, bit commit, bit rewind, longint t,
                           bit maybe = 1'b0);
    entry_t e;
    e.data  = data;
    e.wtime = t;
    e.pre   = 1'b0;
    e.maybe = maybe;
    if (wrote && maybe) n_write_maybe++;
    if (wrote) n_write++;
    if (pkt && rewind) begin
      n_rewind++;
      if (wrote) n_rewind_with_write++;
      n_rewound += pend.size() + int'(wrote);
      pend.delete();
      return;
    end
    if (wrote) pend.push_back(e);
    if (!pkt || commit) begin
      if (pkt) begin
        n_commit++;
        if (wrote) n_commit_with_write++;
      end
      foreach (pend[i]) q.push_back(pend[i]);
      pend.delete();
    end
  endfunction

  // Every entry held so far, committed or not, is wiped by the reset (a commit that the
  // writer still makes in the window moves such entries, still marked, into the committed
  // list).
  function void reset_event(longint t);
    n_resets++;
    last_evt = t;
    foreach (q[i]) q[i].pre = 1'b1;
    foreach (pend[i]) pend[i].pre = 1'b1;
  endfunction

  // Both sides are out of reset and settled: what was written before is gone.
  function void window_end();
    entry_t keep[$];
    foreach (q[i]) begin
      if (!q[i].pre) keep.push_back(q[i]);
      else n_lost_pre++;
    end
    q = keep;
    keep.delete();
    foreach (pend[i]) if (!pend[i].pre) keep.push_back(pend[i]);
    pend = keep;
  endfunction

  function void read_edge(logic [39:0] data, longint t);
    int k;
    k = -1;
    foreach (q[i]) begin
      if (q[i].data == data) begin
        k = i;
        break;
      end
    end
    n_read++;
    if (k < 0) begin
      error($sformatf("read %h at %0d ps: not a committed, unread entry", data, t));
      return;
    end
    for (int i = 0; i < k; i++) begin
      if (!q[i].pre && !q[i].maybe) begin
        error($sformatf("entry %h lost: %h read before it at %0d ps", q[i].data, data, t));
      end else begin
        n_lost_pre++;
      end
    end
    if (q[k].maybe) n_read_maybe++;
    if (q[k].pre && !q[k].maybe) begin
      n_read_pre++;
      if (t > last_evt + settle) begin
        error($sformatf(
              "entry %h written before the reset at %0d ps read at %0d ps", data, last_evt, t));
      end
    end
    for (int i = 0; i <= k; i++) void'(q.pop_front());
  endfunction

  // o_wfree at a write edge (before this edge's write): never more than the writer's count.
  // The read side's output register holds the oldest entry outside the 2**AW RAM entries,
  // so the entries written and not yet read may be one more than the depth.
  function void check_wfree(logic [31:0] wfree, bit wfull, longint t);
    int unsigned occ;
    occ = 0;  // entries surely held (an entry that may have been lost is not counted)
    foreach (pend[i]) if (!pend[i].maybe) occ++;
    foreach (q[i]) if (!q[i].maybe) occ++;
    if (wfree > depth) error($sformatf("o_wfree %0d above the depth at %0d ps", wfree, t));
    else if (occ > depth + 1) error($sformatf("%0d entries held, above the depth + 1", occ));
    else if (wfree > depth + 1 - occ) begin
      error($sformatf("o_wfree %0d optimistic: %0d entries held at %0d ps", wfree, occ, t));
    end
    if (wfull != (wfree == 0)) begin
      error($sformatf("o_wfull %0b with o_wfree %0d at %0d ps", wfull, wfree, t));
    end
  endfunction

  // o_rlevel at a read edge: never more than the committed, unread entries.
  function void check_rlevel(logic [31:0] rlevel, bit rvalid, bit in_window, longint t);
    if (rlevel > q.size()) begin
      error($sformatf("o_rlevel %0d optimistic: %0d committed unread at %0d ps", rlevel, q.size(), t
            ));
    end
    if (!in_window && rvalid && rlevel == 0) begin
      error($sformatf("o_rvalid with o_rlevel 0 at %0d ps", t));
    end
  endfunction

  // Entries written and not yet read (committed or not).
  function int unsigned held();
    return pend.size() + q.size();
  endfunction

  // No committed entry left that must still be read.
  function bit empty();
    foreach (q[i]) if (!q[i].maybe) return 1'b0;
    return 1'b1;
  endfunction

  function void final_check(logic [31:0] wfree, logic [31:0] rlevel, bit rvalid);
    if (!empty()) error($sformatf("%0d committed entries never read", q.size()));
    foreach (pend[i]) begin
      if (!pend[i].maybe) begin
        error($sformatf("%0d entries left uncommitted", pend.size()));
        break;
      end
    end
    if (wfree != depth) error($sformatf("o_wfree %0d after the drain", wfree));
    if (rlevel != 0 || rvalid)
      error($sformatf("o_rlevel %0d, o_rvalid %0b after the drain", rlevel, rvalid));
  endfunction

  function void report();
    $display("ita_afifo_sb: %0d writes, %0d reads, %0d commits (%0d with a write),", n_write,
             n_read, n_commit, n_commit_with_write);
    $display("ita_afifo_sb: %0d rewinds (%0d with a write, %0d entries), %0d resets,", n_rewind,
             n_rewind_with_write, n_rewound, n_resets);
    $display("ita_afifo_sb: %0d pre-reset entries read, %0d wiped, %0d write cycles at capacity",
             n_read_pre, n_lost_pre, n_full);
    $display("ita_afifo_sb: %0d writes during a reset window, %0d of them read", n_write_maybe,
             n_read_maybe);
    if (n_read < 100) error("fewer than 100 entries read");
    if (n_full == 0) error("the FIFO was never at capacity (o_wfull or 2**AW entries unread)");
    if (pkt && (n_commit_with_write == 0 || n_rewind_with_write == 0)) begin
      error("no commit or no rewind together with a write");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
  endfunction
endclass : ita_afifo_sb
