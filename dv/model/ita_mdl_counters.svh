// ita_mdl_counters: the counts the observability unit must hold, as the reference model
// accumulates them: packets and bytes per port and direction, per global queue (enqueue,
// dequeue, drop) and per drop reason.
class ita_mdl_counters;
  typedef struct {
    longint unsigned pkts;
    longint unsigned bytes;
  } cnt_t;

  ita_mdl_cfg cfg;
  cnt_t       rx[int unsigned];
  cnt_t       tx[int unsigned];
  cnt_t       enq[int unsigned];
  cnt_t       deq[int unsigned];
  cnt_t       qdrop[int unsigned];
  cnt_t       drop[int unsigned];

  function new(ita_mdl_cfg c);
    cfg = c;
    clear();
  endfunction

  function void clear();
    for (int unsigned p = 0; p <= cfg.nports; p++) begin
      rx[p] = '{0, 0};
      tx[p] = '{0, 0};
    end
    for (int unsigned q = 0; q < cfg.total_queues(); q++) begin
      enq[q]   = '{0, 0};
      deq[q]   = '{0, 0};
      qdrop[q] = '{0, 0};
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) drop[r] = '{0, 0};
  endfunction

  // Subtracts a reading taken earlier (b, indexed alike): what was counted since then.
  function void sub(ita_mdl_counters b);
    foreach (rx[i]) rx[i] = '{rx[i].pkts - b.rx[i].pkts, rx[i].bytes - b.rx[i].bytes};
    foreach (tx[i]) tx[i] = '{tx[i].pkts - b.tx[i].pkts, tx[i].bytes - b.tx[i].bytes};
    foreach (enq[i]) enq[i] = '{enq[i].pkts - b.enq[i].pkts, enq[i].bytes - b.enq[i].bytes};
    foreach (deq[i]) deq[i] = '{deq[i].pkts - b.deq[i].pkts, deq[i].bytes - b.deq[i].bytes};
    foreach (qdrop[i])
    qdrop[i] = '{qdrop[i].pkts - b.qdrop[i].pkts, qdrop[i].bytes - b.qdrop[i].bytes};
    foreach (drop[i]) drop[i] = '{drop[i].pkts - b.drop[i].pkts, drop[i].bytes - b.drop[i].bytes};
  endfunction

  function void add_rx(int unsigned p, int unsigned n);
    rx[p].pkts += 1;
    rx[p].bytes += n;
  endfunction

  function void add_tx(int unsigned p, int unsigned n);
    tx[p].pkts += 1;
    tx[p].bytes += n;
  endfunction

  function void add_enq(int unsigned q, int unsigned n);
    enq[q].pkts += 1;
    enq[q].bytes += n;
  endfunction

  function void add_deq(int unsigned q, int unsigned n);
    deq[q].pkts += 1;
    deq[q].bytes += n;
  endfunction

  function void add_qdrop(int unsigned q, int unsigned n);
    qdrop[q].pkts += 1;
    qdrop[q].bytes += n;
  endfunction

  function void add_drop(int unsigned r, int unsigned n);
    drop[r].pkts += 1;
    drop[r].bytes += n;
  endfunction
endclass : ita_mdl_counters
