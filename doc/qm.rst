Queue manager (QM)
==================

The queue manager keeps the packet descriptors and one linked list of descriptors per queue,
for every queue of every port, the CPU port included. It takes one enqueue from the buffer
manager and one dequeue from the scheduler per cycle, forwards between them when both hit one
queue, stamps each descriptor with its enqueue time and answers each dequeue with the
descriptor at a fixed latency. Top module ``ita_qm`` (``rtl/qm/``), parameter ``CFG``.

Files: ``ita_qm_pkg.sv`` (constants, table layouts), ``ita_qm.sv`` (top: descriptor pool and
free list, descriptor and link RAMs, dequeue pipeline, events, table access),
``ita_qm_queues.sv`` (per-queue state and list updates). The free list is the common cell
``ita_ram_fifo`` (a first-word-fall-through FIFO on a one-read one-write RAM with a fill
sweep), as in the buffer manager.

Function
--------

* **Pool.** ``CFG.NPDS`` descriptors (Edge-switch 16,384, Lab-min 256). A descriptor holds an
  ``ita_pkg::qm_pkt_t`` (the enqueued packet with ``ts_enq`` = ``i_ts`` of the enqueue cycle)
  in the descriptor RAM and the next descriptor of its queue in the descriptor link RAM. The
  free list is filled with every descriptor by the init sweep; an enqueue takes its head, a
  dequeue returns the dequeued descriptor one cycle after its RAM read. ``o_pd_free`` is the
  free count, updated the cycle after each enqueue and each return.
* **Queues.** ``total_queues(CFG)`` = (NPORTS + 1) x NQUEUES queues (Edge-switch 72, Lab-min
  20), global queue id = port x NQUEUES + queue. Per queue, in flops: head, the descriptor after
  the head, tail, packets and cells. Keeping the descriptor after the head lets one queue be
  dequeued in back-to-back cycles: a dequeue moves the head to it and, with three or more
  packets queued, reads the link RAM for the new one; that read lands in the next cycle and is
  forwarded to a dequeue of the same queue in that cycle.
* **Enqueue and dequeue in one cycle on one queue** (packets queued before the cycle):

  .. list-table::
     :header-rows: 1

     * - packets
       - result
     * - 0
       - bypass: the dequeue takes the packet being enqueued (from the enqueue, not the RAM);
         no descriptor is used, the queue stays empty
     * - 1
       - head and tail become the new packet
     * - 2
       - head moves to the old tail, the new packet is after it and the tail
     * - 3 or more
       - head moves to the descriptor after it (link read for the next one), the new packet
         is the tail

* **Queue status.** ``o_q_pkts[q]`` (``pd_cnt_t``) is the number of packets enqueued and not
  yet dequeue-requested, a register updated the cycle after each enqueue and each dequeue
  request: in cycle t it counts every request up to cycle t-1.
* **Occupancy**. ``o_q_cells[q]`` (``cell_cnt_t``, ``CELL_W`` + 1 bits)
  is the number of cells of the packets in queue q: a register, the cells of an enqueue added in
  the cycle after it, the cells of a dequeued packet subtracted in the cycle after its descriptor
  is read (two cycles after the request). ``o_port_cells[p]`` is the same sum over all queues of
  port p (CPU port last). A copy of a multicast frame counts the frame's cells in its own queue,
  so the sums over queues, and even one queue's count (two copies of a frame in one queue: a list
  entry, the mirror copy and the CPU copy can name the same queue), can exceed the buffer; a count
  that would wrap its ``CELL_W`` + 1 bits is asserted against. They are the occupancy inputs of
  the buffer manager's admission and the observability unit's watermarks (top-level net
  ``q_cells``).
* **Events.** ``o_evt_enq`` one cycle after each enqueue, ``o_evt_deq`` with each dequeue
  response; ``idx`` = global queue id, ``bytes`` = frame length.
* **Protocol.** A dequeue request is only legal for a queue with a packet not yet requested
  (``o_q_pkts`` not zero, or the enqueue of the same cycle into it); a request for an empty
  queue is asserted never to happen. An enqueue is only legal with a free descriptor (the
  buffer manager counts against ``o_pd_free``); asserted. A multicast copy (``mcast`` = 1) is
  enqueued like any other packet; the queue manager does not look at it.
* **Dequeue hold**. A ``TBL_QM_PD`` read that waited
  ``TA_CLAIM_WAIT`` = 16 cycles for a cycle without a dequeue request raises ``o_deq_hold``
  for one cycle (a register); the scheduler issues no dequeue request in the cycle after it,
  and the read is served then. At most one hold per access.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type
     - meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core_clk, synchronous active-low reset
   * - ``i_ts``
     - in
     - ``ts_t``
     - timestamp from CTL, written into each descriptor as ``ts_enq``
   * - ``i_enq``
     - in
     - ``enq_req_t``
     - enqueue from BM, at most one per cycle, no ready
   * - ``o_pd_free``
     - out
     - ``pd_cnt_t``
     - free descriptors (to BM)
   * - ``i_deq``
     - in
     - ``deq_req_t``
     - dequeue request from SCH, at most one per cycle, no ready
   * - ``o_deq_rsp``
     - out
     - ``deq_rsp_t``
     - the dequeued packet with the request's port and queue, ``QM_DEQ_LAT`` = 2 cycles after
       the request, from a register
   * - ``o_q_pkts``
     - out
     - ``pd_cnt_t [total_queues]``
     - per global queue id: packets enqueued and not yet dequeue-requested
   * - ``o_q_cells``, ``o_port_cells``
     - out
     - ``cell_cnt_t [total_queues]``, ``cell_cnt_t [all_ports]``
     - cells per global queue and per port (Occupancy above), registers
   * - ``o_deq_hold``
     - out
     - 1
     - one-cycle pulse: no dequeue request in the next cycle, please (a table read claims the
       descriptor RAM's read port)
   * - ``o_evt_enq``, ``o_evt_deq``
     - out
     - ``cnt_evt_t``
     - enqueue and dequeue events
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_QM_QUEUE``, ``TBL_QM_PD``); ``o_ta_rsp`` is all zero between
       responses
   * - ``o_init_done``
     - out
     - 1
     - init sweep finished

Pipeline and latency
--------------------

Core cycles, fixed by construction.

.. list-table::
   :header-rows: 1

   * - path
     - latency
   * - dequeue request (``i_deq.vld``) to ``o_deq_rsp.vld``
     - **2** (``QM_DEQ_LAT``), every request, asserted (``a_deq_latency``)
   * - enqueue (``i_enq.vld``) to ``o_q_pkts`` and ``o_pd_free``
     - **1**
   * - enqueue to a dequeue of it
     - **0** (same-cycle bypass of an empty queue), else from the next cycle
   * - enqueue to ``o_evt_enq``; dequeue request to ``o_evt_deq``
     - **1**; **2**
   * - reset release to ``o_init_done``
     - NPDS + 1 (Edge-switch 16,385; Lab-min 257)

Dequeue, request in cycle t: in t the queue id selects the head (and, for the bypass, the
enqueue of the cycle); the descriptor RAM is read at the head; the link RAM at the descriptor
after the head (three or more packets); the queue state is updated. In t+1 the descriptor comes
from the RAM (or the bypass register), the cell count is subtracted, the descriptor goes back
to the free list and the response register is loaded. In t+2 ``o_deq_rsp`` is valid.

Idle-latency budget "enqueue and scheduler 5": the enqueue shows in ``o_q_pkts`` 1 cycle
later, the scheduler takes 2 cycles to its request (its chapter), the dequeue response 2 more:
5 from the enqueue to the descriptor at the editor.

The deepest combinational paths: a queue-id select (72 to 1 on Edge-switch) of the head or of
the descriptor after the head into a RAM address, with the forwarding of the link RAM data of
the previous cycle (a 2-to-1 select after the RAM output); per queue, a 15-bit increment or
decrement of the packet count and a 15-bit add and subtract of the cell count.

RAMs
----

Edge-switch figures first, Lab-min in brackets.

.. list-table::
   :header-rows: 1

   * - RAM
     - width x depth
     - ports
     - access rate
   * - descriptor RAM (``qm_pkt_t``)
     - ``$bits(qm_pkt_t)`` (253) x 16,384 (x 256)
     - one read, one write (``ita_ram_1r1w``)
     - read: one (dequeue, else table read); write: one (enqueue)
   * - descriptor link RAM
     - 14 x 16,384 (8 x 256)
     - one read, one write
     - read: one (dequeue with three or more packets, else table read); write: one (enqueue
       into a queue that holds packets)
   * - free list
     - 14 x 16,384 (8 x 256)
     - one read, one write
     - one push (dequeue), one pop (enqueue)

The per-queue state (72 x 73 bits on Edge-switch) is in flops: an enqueue and a dequeue touch
two queues in one cycle and a dequeue of the same queue may follow in the next.

Hazards and how they are resolved
---------------------------------

* **Same queue, same cycle**: the table above. The bypass takes the enqueue's packet into the
  dequeue pipeline, since the descriptor RAM returns the old contents for an address written
  in the same cycle.
* **Back-to-back dequeues of one queue**: the descriptor after the head is kept in flops; its
  successor, read from the link RAM, is forwarded in the cycle it lands. With two packets the
  new head is the tail (no read); with one the queue empties.
* **Link writes and reads**: an enqueue writes the link entry of the tail; a dequeue reads the
  link entry of the descriptor after the head only with three or more packets, so that entry
  is never the tail and was written in an earlier cycle.
* **Descriptor reuse**: a dequeued descriptor returns to the free list one cycle after its RAM
  read; it can be allocated (and its RAM entry written) one cycle after that at the earliest.

Tables
------

Both read only (a write answers ``err`` = 1, as does an index out of range). Layouts are packed
structs in ``ita_qm_pkg``, bit 0 first; response two cycles after the access is served.

.. list-table::
   :header-rows: 1

   * - table
     - index
     - data
   * - ``TBL_QM_QUEUE``
     - global queue id
     - ``qm_ta_queue_t``: bits 13:0 head, 27:14 descriptor after the head, 41:28 tail, 56:42
       packets, 71:57 cells. Pointers are meaningful where the packet count covers them (head
       and tail from 1, the descriptor after the head from 2). Served at once from the flops.
   * - ``TBL_QM_PD``
     - descriptor
     - ``qm_ta_pd_t``: bits 13:0 next descriptor (not meaningful for a tail), 27:14 first
       cell, 41:28 cells, 55:42 length, bit 56 multicast, 60:57 ingress port, 92:61 ingress
       timestamp, 124:93 enqueue timestamp. The editor's fields of the descriptor are not
       shown. Served in a cycle without a dequeue request; after 16 cycles it raises
       ``o_deq_hold`` and is served in the cycle after the hold (response at most 20 cycles
       after the request while the scheduler honours the hold).

Init sweep
----------

The free list is filled with every descriptor, one per cycle; ``o_init_done`` rises one cycle
after. Packet and cell counts reset to zero; the pointers and the RAMs are not cleared (a
pointer is read only where the counts say it is valid, a descriptor only after its enqueue).

Assertions
----------

Fixed dequeue latency; no dequeue of an empty queue; enqueue and dequeue ports and queues in
range; no enqueue or dequeue before the init sweep; an enqueue has a free descriptor, has
cells; free count within the pool; per queue packets within the pool and cell counts
that do not wrap, and an empty queue holds no cells; the free-list FIFO's own assertions;
table response two cycles after service. Simulation only (a shadow allocated bit per
descriptor, under ``ifndef SYNTHESIS``): no descriptor allocated twice, none freed twice, no
dequeue of a free descriptor.

Known limitations
-----------------

* A queue's cell count (``CELL_W`` + 1 bits) wraps past 32,767 cells; on Edge-switch
  (16,384 cells) that takes more than two copies of each buffered frame in one queue, which
  only a replication list naming one port several times, together with the mirror and CPU
  copies to that queue, can make. Asserted, not prevented.
* ``TBL_QM_PD`` depends on the scheduler honouring ``o_deq_hold``; a scheduler that dequeues
  in every cycle regardless keeps the access waiting (it is served in the first cycle without
  a dequeue, or times out in CTL).

Verification status
-------------------

This revision (occupancy outputs, dequeue hold, multicast copies enqueued): lint (Verilator
``-Wall``, slang) and Verible's format check, and the top-level runs listed in the buffer
manager's chapter, in which the queue manager takes every enqueue. The dequeue hold is not
taken by the scheduler yet and no run exercises it. The earlier revisions:

Run with the buffer manager's debug bench (see the buffer manager's chapter):
lint clean (Verilator ``-Wall``, slang) and the Yosys structural check clean on ``ita_qm`` in
both configurations; random traffic on both configurations with a scheduler model that
dequeues in bursts, from one or two queues only in some runs, and also dequeues a queue in the
cycle its first packet is enqueued. The bench counted each same-queue case (0, 1, 2 and 3 or
more packets) and back-to-back dequeues of one queue in those runs; per-queue order and the
dequeued descriptors checked, every descriptor back in the free list at the end.

The project's BM/QM testbench (``make test TB=bmqm``, written by another engineer; its runs are
in the test plan's buffer-manager chapter) covers same-queue enqueue and dequeue on empty and
one-cell queues and reset in the middle of traffic; the top-level tests run the unit in the
whole switch. Not run: coverage measurement, formal proofs of this unit.
