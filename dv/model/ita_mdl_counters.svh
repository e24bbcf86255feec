// ita_mdl_counters: the counts the observability unit must hold, as the reference model
// accumulates them: packets and bytes per port and direction, per global queue (enqueue,
// dequeue, drop), per drop reason, the replicator's copies per queue (enqueued, dropped) and
// per drop reason, and the exact-match engine's maintenance events.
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
  cnt_t       mc_copy[int unsigned];
  cnt_t       mc_qdrop[int unsigned];
  cnt_t       mc_drop[int unsigned];
  cnt_t       em[int unsigned];
  // Enqueues and dequeues of copies predicted dropped at the dispatcher (transmit disabled)
  // that a drop the model cannot time may have taken before their enqueue
  cnt_t       enq_opt[int unsigned];
  // Copies predicted dropped at the dispatcher (transmit disabled) of replicated frames lost
  // whole: the model does not count them, but where the frame reached the replicator and only
  // its other copies were dropped (admission per copy), the switch enqueued, dequeued and
  // dropped them (per queue; their dispatcher drops in txd_plus)
  cnt_t       enq_plus[int unsigned];
  cnt_t       txd_plus;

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
      enq[q] = '{0, 0};
      deq[q] = '{0, 0};
      qdrop[q] = '{0, 0};
      mc_copy[q] = '{0, 0};
      mc_qdrop[q] = '{0, 0};
      enq_opt[q] = '{0, 0};
      enq_plus[q] = '{0, 0};
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      drop[r] = '{0, 0};
      mc_drop[r] = '{0, 0};
    end
    for (int unsigned e = 0; e < 8; e++) em[e] = '{0, 0};
    txd_plus = '{0, 0};
  endfunction

  // Takes the values of another record (indexed alike).
  function void copy_from(ita_mdl_counters b);
    rx = b.rx;
    tx = b.tx;
    enq = b.enq;
    deq = b.deq;
    qdrop = b.qdrop;
    drop = b.drop;
    mc_copy = b.mc_copy;
    mc_qdrop = b.mc_qdrop;
    mc_drop = b.mc_drop;
    em = b.em;
    enq_opt = b.enq_opt;
    enq_plus = b.enq_plus;
    txd_plus = b.txd_plus;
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
    foreach (mc_copy[i])
    mc_copy[i] = '{mc_copy[i].pkts - b.mc_copy[i].pkts, mc_copy[i].bytes - b.mc_copy[i].bytes};
    foreach (mc_qdrop[i])
    mc_qdrop[i] = '{mc_qdrop[i].pkts - b.mc_qdrop[i].pkts, mc_qdrop[i].bytes - b.mc_qdrop[i].bytes};
    foreach (mc_drop[i])
    mc_drop[i] = '{mc_drop[i].pkts - b.mc_drop[i].pkts, mc_drop[i].bytes - b.mc_drop[i].bytes};
    foreach (em[i]) em[i] = '{em[i].pkts - b.em[i].pkts, 0};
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

  function void add_mc_copy(int unsigned q, int unsigned n);
    mc_copy[q].pkts += 1;
    mc_copy[q].bytes += n;
  endfunction

  function void add_mc_qdrop(int unsigned q, int unsigned n);
    mc_qdrop[q].pkts += 1;
    mc_qdrop[q].bytes += n;
  endfunction

  function void add_mc_drop(int unsigned r, int unsigned n);
    mc_drop[r].pkts += 1;
    mc_drop[r].bytes += n;
  endfunction

  function void add_drop(int unsigned r, int unsigned n);
    drop[r].pkts += 1;
    drop[r].bytes += n;
  endfunction
endclass : ita_mdl_counters
