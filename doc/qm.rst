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
  ``ita_pkg::qm_pkt_t`` (267 bits: the enqueued packet with ``ts_enq`` = ``i_ts`` of the
  enqueue cycle) in the descriptor RAM and the next descriptor of its queue in the descriptor
  link RAM. The free list is filled with every descriptor by the init sweep; an enqueue takes
  its head, a dequeue returns the dequeued descriptor one cycle after the request.
  ``o_pd_free`` is the free count, updated the cycle after each enqueue and each return.
* **Queues.** ``total_queues(CFG)`` = (NPORTS + 1) x NQUEUES queues (Edge-switch 72, Lab-min
  20), global queue id = port x NQUEUES + queue. Per queue, in flops: head, the descriptor after
  the head, tail, packets and cells. Keeping the descriptor after the head lets one queue be
  dequeued in back-to-back cycles: a dequeue moves the head to it and, with three or more
  packets queued, reads the link RAM for the new one; that read lands in the next cycle and is
  forwarded to a dequeue of the same queue in that cycle.
* **Head store.** What a dequeue answers with, the packet of the queue's head, never waits for
  the descriptor RAM in the dequeue's own cycle. Each queue's head packet is in exactly one
  place (asserted at every dequeue):

  .. list-table::
     :header-rows: 1

     * - place
       - how the head got there
       - a dequeue in cycle t takes it
     * - enqueue stage (the registered enqueue, cycle after the enqueue)
       - enqueued into an empty queue, or into a one-packet queue dequeued in the same cycle
       - from the stage register, into the response stage register at the end of t
     * - refill R1, R2, R3 (a descriptor RAM read in flight: R1 the bank access, R2 the data,
         R3 the landing register)
       - a dequeue of a queue with two packets or more made the descriptor after the head the
         new head; the refill reads its packet from the descriptor RAM
       - R1 (refill issued in t-1): the data landing in t+1; R2: the landing register in t+1;
         R3: from the landing register into the response stage register at the end of t
     * - head store A or B (two register files of one 267-bit entry per queue, one read and
         one write port each; a flag per queue names the one that holds it)
       - A is written from the enqueue stage, B from the landing register, when no dequeue
         takes the head in that cycle
       - the store's read of cycle t, data in t+1

  So a refill can be issued in every cycle (one dequeue per cycle), each dequeue of a queue
  dequeued in back-to-back cycles takes the refill issued by the dequeue before it, and the
  descriptor RAM's read is pipelined (registered address and enables, bank select after the
  banks) without changing the dequeue latency.
* **Descriptor RAM.** ``qm_desc_banks(CFG)`` banks of one-port RAM (Edge-switch 8 banks of
  2,048 descriptors, Lab-min 2 of 128); descriptor d is in bank d mod banks, at address
  d / banks, so that consecutive descriptors of the free list fill different banks. Every
  stored enqueue is written (also those that go to the head store, so that ``TBL_QM_PD`` always
  reads the RAM); reads are refills and table reads. A read has its bank in its access cycle.
  Writes come from the enqueue stage register through a write buffer of ``WB_D`` = 6 entries:
  per cycle the two oldest pending writes (buffer entries first, then the arriving one) are
  written, each to a bank the read of the cycle does not use, the second only to a bank other
  than the first's, so a write never passes an older one to the same bank. A read of a
  descriptor that waits in the buffer takes the newest such entry (forwarding register in the
  access cycle). With ``WB_TH`` = 3 entries or more the queue manager raises ``o_deq_hold``
  in every cycle (and serves no table read); the scheduler then issues no dequeue, so no
  refill reads from the third cycle on, and the buffer, which grows by at most one entry per
  cycle, holds at most ``WB_TH`` + 3 = ``WB_D`` entries (asserted).
* **Enqueue and dequeue in one cycle on one queue** (packets queued before the cycle):

  .. list-table::
     :header-rows: 1

     * - packets
       - result
     * - 0
       - bypass: the dequeue takes the packet being enqueued (from the enqueue, not the RAM);
         no descriptor is used, the queue stays empty
     * - 1
       - head and tail become the new packet (its head packet: the enqueue stage)
     * - 2
       - head moves to the old tail (refill), the new packet is after it and the tail
     * - 3 or more
       - head moves to the descriptor after it (refill; link read for the next one), the new
         packet is the tail

* **Queue status.** ``o_q_pkts[q]`` (``pd_cnt_t``) is the number of packets enqueued and not
  yet dequeue-requested, a register updated the cycle after each enqueue and each dequeue
  request: in cycle t it counts every request up to cycle t-1.
* **Occupancy**. ``o_q_cells[q]`` is the number of cells of the packets in queue q: the
  cells of an enqueue added in the cycle after it, the cells of a dequeued packet subtracted
  two cycles after the request (the response cycle). ``o_port_cells[p]`` is the same sum over
  all queues of port p (CPU port last). A copy of a multicast frame counts the frame's cells
  in its own queue, so a count reaches ``qm_cells_max(CFG)`` = (NPDS + ``QM_DEQ_LAT``) x the
  largest frame's cells (Edge-switch 2,359,584, Lab-min 8,256), far above the buffer. Each
  count register has ``qm_cells_w(CFG)`` bits (Edge-switch 22, Lab-min 14; checked at
  elaboration) and is exact at every reachable value. Each output is its count less the
  decrement of the cycle, saturated: ``o_q_cells`` and ``o_port_cells`` (``adm_cells_t``, 18
  bits), the buffer manager's admission occupancy, at ``qm_adm_sat(CFG)`` (Edge-switch
  262,143; Lab-min 65,535, above every Lab-min count); ``o_q_cells_wm`` (``cell_cnt_t``, 15
  bits), the observability unit's watermark occupancy and the ``TBL_QM_QUEUE`` cells field, at
  32,767 (reached on Edge-switch only). In the response cycle one subtractor forms the low 15
  bits of the decremented queue's count (and one its port's) from the dequeued packet's cell
  count, registered in stage 1; each count's one adder adds its operand (the enqueue's cells,
  the decrement's negative or their difference, formed once for all counts) into its register
  at the cycle's end, so no RAM output reaches a counter's adder in one cycle. Top-level nets:
  ``q_cells`` and ``port_cells`` to the buffer manager, ``q_cells_wm`` to the observability
  unit; the scheduler takes ``o_q_pkts`` only.
* **Admission occupancy.** ``qm_adm_ref_max(CFG)`` is the largest operand that the buffer
  manager's admission (its chapter, "Enqueue stage and admission") compares with a queue's or
  a port's count: the dynamic threshold, alpha x shared free cells, at most 8 x the buffer's
  cells, and a reserve or port limit less the frame's cells, at most 32,767 (Edge-switch
  131,072, Lab-min 32,767). ``qm_adm_sat(CFG)`` is all ones in the fewest bits that hold a
  value above it; elaboration checks that it is above ``qm_adm_ref_max`` and fits
  ``adm_cells_t``. A count at or above the saturation reads as it, above every threshold, reserve and port limit, so
  with every ``ALPHA``, ``RESERVE`` and ``PLIM`` setting each test decides as with the exact
  count, and a smaller count is the exact one. The buffer manager asserts its threshold within
  8 x the buffer's cells (``a_thr_range``); this unit asserts each output against its count.
* **Events.** ``o_evt_enq`` one cycle after each enqueue, ``o_evt_deq`` with each dequeue
  response; ``idx`` = global queue id, ``bytes`` = frame length.
* **Protocol.** A dequeue request is only legal for a queue with a packet not yet requested
  (``o_q_pkts`` not zero, or the enqueue of the same cycle into it); a request for an empty
  queue is asserted never to happen. No dequeue request in the cycle after ``o_deq_hold``
  (asserted). An enqueue is only legal with a free descriptor (the buffer manager counts
  against ``o_pd_free``); asserted. A multicast copy (``mcast`` = 1) is enqueued like any other
  packet; the queue manager does not look at it.
* **Dequeue hold**. ``o_deq_hold`` (a register) asks for no dequeue request in the next
  cycle, for two reasons: a ``TBL_QM_PD`` read that waited ``TA_CLAIM_WAIT`` = 16 cycles for a
  cycle without a dequeue request raises it for one cycle (at most once per access; the read is
  served in the cycle after the hold), and a write buffer holding ``WB_TH`` entries or more
  raises it in every cycle until it holds fewer.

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
     - ``adm_cells_t [total_queues]``, ``adm_cells_t [all_ports]``
     - cells per global queue and per port, saturated at ``qm_adm_sat`` (Occupancy above),
       registers less the decrement of the cycle (to BM's admission)
   * - ``o_q_cells_wm``
     - out
     - ``cell_cnt_t [total_queues]``
     - cells per global queue, saturated at 32,767, registers less the decrement of the cycle
       (to OBS's watermarks)
   * - ``o_deq_hold``
     - out
     - 1
     - no dequeue request in the next cycle (Dequeue hold above: a waiting table read, or a
       write buffer at its threshold)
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
   * - dequeue request to its cells leaving ``o_q_cells`` and ``o_port_cells``
     - **2**
   * - refill: dequeue request to the new head's data (descriptor RAM read)
     - **2** (registered address in the request cycle, bank access in the next, data and
       forwarding in the one after)
   * - table access served to ``o_ta_rsp``
     - **2** (``TBL_QM_QUEUE``, errors), **3** (``TBL_QM_PD``)
   * - reset release to ``o_init_done``
     - NPDS + 1 (Edge-switch 16,385; Lab-min 257)

Dequeue, request in cycle t:

* t: the queue id selects the head, the descriptor after the head (or the link RAM data of
  the cycle, forwarded) and the counts; the head store is read at the queue id; the link RAM
  is read at the descriptor after the head (three or more packets); a refill of the descriptor
  after the head is issued (two or more packets): its descriptor RAM address and bank are
  registered; the queue state is updated; the place of the head is found (table above), and a
  head from the enqueue stage, the bypass or the landing register R3 is registered.
* t+1: the packet comes from the head store's read data, the refill data landing now, the
  landing register or the register of t; the response register, the event and the dequeued
  cell count are loaded; the descriptor goes back to the free list.
* t+2: ``o_deq_rsp`` valid; the cell count is subtracted from ``o_q_cells`` and
  ``o_port_cells`` and, at the end of the cycle, from the count registers.

A refill issued in t: t+1 the bank access (the bank's enable, address and write data come
from registers: the refill's address register, the write buffer's entries, the enqueue stage),
the forwarding check against the write buffer; t+2 the bank's read data, selected by a
registered bank index, or the forwarding register, is the landing data, registered into the
landing register; t+3 the landing register is written into head store B.

Idle-latency budget "enqueue and scheduler 5": the enqueue shows in ``o_q_pkts`` 1 cycle
later, the scheduler takes 2 cycles to its request (its chapter), the dequeue response 2 more:
5 from the enqueue to the descriptor at the editor, as before the head store.

The deepest combinational paths: a queue-id select (72 to 1 on Edge-switch) of the descriptor
after the head with the forwarding of the link RAM data of the previous cycle into the link
RAM's read address and the refill's address register; the refill data (one-port bank output,
an 8-to-1 bank select, the forwarding select) into the response register of a dequeue that
follows a dequeue of its queue in the cycle before; per queue, a 15-bit increment or
decrement of the packet count and one 15-bit add of the cell count's low bits (its 7 upper
bits are the register, one more or one less, both formed from the register, selected by the
add's carry and the operand's sign, so the 22-bit count has the 15-bit add's carry path);
the decremented queue's count (a 72-to-1 select and a 15-bit subtract from registers) onto
``o_q_cells_wm`` and ``o_q_cells``, whose saturation is decided from the upper bits and an
8-bit compare of the low bits with the decrement (a packet has at most 144 cells), which
settle before the subtract, so it adds no level after the subtract. Bits 17:15 of
``o_q_cells`` and ``o_port_cells`` are the register's, or one less (formed from the selected
register in parallel with the subtract), selected by the subtract's borrow: one 2:1 select
after the subtract on those three bits, then the output select; ``o_q_cells_wm`` takes the
subtract's 15 bits.

RAMs
----

Edge-switch figures first, Lab-min in brackets. Macro shapes and tiles as the rules of the
ASAP7 flow's RAM map (syn/ram) give them for each array; the macro counts of the synthesized
netlists are under Verification status.

.. list-table::
   :header-rows: 1

   * - RAM
     - width x depth
     - ports
     - access rate
     - macro shape, tiles (width x depth) per bank, macros
   * - descriptor RAM (``qm_pkt_t``), ``qm_desc_banks`` banks
     - 267 x 2,048 per bank, 8 banks (267 x 128, 2 banks)
     - one port per bank (``ita_ram_1p``)
     - per cycle one read (refill, else table read) and up to two writes, in different banks
     - ``fakeram7_2048x39``, 7 x 1, 56 (``fakeram7_128x64``, 5 x 1, 10)
   * - head store A and B (``qm_pkt_t`` per queue id value)
     - 267 x 128 each, 72 used (267 x 32, 20 used)
     - one read, one write (``ita_ram_1r1w``)
     - read: one (dequeue); write: one (A: enqueue stage, B: landing register)
     - ``fakeregfile_128x64``, 5 x 1, 10 for both (``fakeregfile_32x46``, 6 x 1, 12)
   * - descriptor link RAM
     - 14 x 16,384 (8 x 256)
     - one read, one write
     - read: one (dequeue with three or more packets, else table read); write: one (one cycle
       after an enqueue into a queue that holds packets, from registers)
     - ``fakeregfile_128x64``, four entries per 56-bit word, 1 x 32, 32
       (``fakeregfile_64x64``, entries packed into its words, 1)
   * - free list
     - 14 x 16,384 (8 x 256)
     - one read, one write
     - one push (dequeue), one pop (enqueue)
     - ``fakeregfile_128x64``, four entries per word, 1 x 32, 32 (``fakeregfile_64x64``,
       packed, 1)

The link RAM and the free list stay on one-read one-write register-file tiles: each needs a
read and a write in the same cycle, and the link RAM's read lands in the next cycle for
back-to-back dequeues of one queue (the pointer after the head is forwarded from it); packed
four entries to a word through the write mask, they fill 56 of the 64 bits. The descriptor RAM
is on the deepest one-port shape, whose 39-bit words seven tiles wide hold the 267-bit
descriptor in 273 bits.

The per-queue state (72 x 80 bits on Edge-switch, the cell count 22 of them) is in flops: an
enqueue and a dequeue touch two queues in one cycle and a dequeue of the same queue may follow
in the next.

Hazards and how they are resolved
---------------------------------

* **Same queue, same cycle**: the table above. The bypass takes the enqueue's packet into the
  dequeue pipeline; no descriptor is written.
* **Back-to-back dequeues of one queue**: the descriptor after the head is kept in flops; its
  successor, read from the link RAM, is forwarded in the cycle it lands. The head's packet
  comes from the refill that the dequeue before issued (R1), landing in the new dequeue's
  stage 1. With two packets the new head is the tail (no link read); with one the queue
  empties.
* **Head places**: a dequeue consumes the place it takes from; a refill stage or the enqueue
  stage that was consumed is not written into the head store, and the store's flag is cleared
  at every dequeue of the queue. The store is written only for a head no dequeue takes in that
  cycle, so a store read never meets a write of the same entry.
* **Descriptor RAM bank conflicts**: a read has the bank; a write to it waits in the write
  buffer, and a read of a waiting descriptor is forwarded from the newest entry with its
  address. A refill reads a descriptor enqueued at least one cycle before the refill's request,
  so it is in the RAM or in the buffer when the bank is accessed. Two writes of one cycle are
  to different banks, so a descriptor freed and allocated again while its earlier write still
  waits is written in order.
* **Link writes and reads**: an enqueue writes the link entry of the tail in the next cycle
  from registers; a read of that entry in the cycle of the write takes the written value
  (forwarding register). A dequeue reads the link entry of the descriptor after the head only
  with three or more packets, so that entry is never the tail.
* **Descriptor reuse**: a dequeued descriptor returns to the free list one cycle after the
  request, after its packet has reached stage 1; it can be allocated one cycle after that at
  the earliest.

Tables
------

Both read only (a write answers ``err`` = 1, as does an index out of range). Layouts are packed
structs in ``ita_qm_pkg``, bit 0 first; response two cycles after a ``TBL_QM_QUEUE`` read or an
error is served, three after a ``TBL_QM_PD`` read.

.. list-table::
   :header-rows: 1

   * - table
     - index
     - data
   * - ``TBL_QM_QUEUE``
     - global queue id
     - ``qm_ta_queue_t``: bits 13:0 head, 27:14 descriptor after the head, 41:28 tail, 56:42
       packets, 71:57 cells (``o_q_cells_wm``, saturated at 32,767). Pointers are meaningful
       where the packet count covers them (head and tail from 1, the descriptor after the
       head from 2). Served at once from the flops.
   * - ``TBL_QM_PD``
     - descriptor
     - ``qm_ta_pd_t``: bits 13:0 next descriptor (not meaningful for a tail), 27:14 first
       cell, 41:28 cells, 55:42 length, bit 56 multicast, 60:57 ingress port, 92:61 ingress
       timestamp, 124:93 enqueue timestamp. The editor's fields of the descriptor are not
       shown. Served in a cycle without a dequeue request and with fewer than ``WB_TH``
       entries in the write buffer; after 16 cycles it raises ``o_deq_hold`` and is served
       in the cycle after the hold unless the write buffer is at its threshold then (it
       drains within ``WB_D`` cycles without dequeues). The data is the descriptor RAM's (or
       the write buffer's newest entry of the descriptor) and the link RAM's.

Init sweep
----------

The free list is filled with every descriptor, one per cycle; ``o_init_done`` rises one cycle
after. Packet and cell counts, the head store's flags, the refill stages and the write buffer
reset to empty; the pointers and the RAMs are not cleared (a pointer is read only where the
counts say it is valid, a descriptor and a head-store entry only after they were written).

Assertions
----------

Fixed dequeue latency; no dequeue of an empty queue; no dequeue in the cycle after a hold;
enqueue and dequeue ports and queues in range; no enqueue or dequeue before the init sweep; an
enqueue has a free descriptor, has cells, and at most the largest frame's, as has each
decrement; free count within the pool; per queue packets within the pool; per queue and per port
the next cell count equal to the exact sum and within ``qm_cells_max``, no decrement of more
cells than held, each admission output the count less the cycle's decrement saturated at
``qm_adm_sat`` and each watermark output the same saturated at 32,767; an empty queue holds no
cells; the head of a dequeued queue in exactly one place, none for a bypass; no
two head-store writes of one queue in a cycle; at most one access per descriptor RAM bank and
cycle, the write buffer within ``WB_D`` entries, no write past an older one to its bank; the
free-list FIFO's own assertions; table responses two (queue) and three (descriptor) cycles after
service. Simulation only (a shadow allocated bit per descriptor, under ``ifndef SYNTHESIS``): no
descriptor allocated twice, none freed twice, no dequeue of a free descriptor.

Known limitations
-----------------

* ``TBL_QM_PD`` and the write buffer depend on the scheduler honouring ``o_deq_hold``
  (asserted); a scheduler that dequeues regardless keeps a descriptor read waiting and can
  overflow the write buffer.
* The write buffer holds back a write only while a read uses its bank. With enqueues in every
  cycle and reads that keep meeting the oldest write's bank, it can reach its threshold; the
  holds then stop the dequeues until it drains, which under an unbroken run of enqueues whose
  descriptors are all in one bank lasts as long as that run (the free list's order decides the
  banks; consecutive descriptors of the init sweep are in different banks). No run measured
  how often the hold is raised for the write buffer; the bench's summary line counts the holds
  honoured.

Verification status
-------------------

This revision (admission outputs saturated at ``qm_adm_sat``, watermark output at 32,767):
``make lint`` and ``make elab`` clean; ``make test TB=bmqm CFG=lab`` 15 of 16 runs pass,
``reserve`` fails as listed in the known failures; ``CFG=edge`` 16 of 16 pass; top-level
Lab-min runs counters, obs_exact, buffer_exhaust, mc_random, slow_port, table_range and
shaper pass. No run of the suite takes a count above 32,767: the admission at such counts
(alpha 8 and 4 among other codes, reserves and port limits at random) was checked only by a
scratch bench outside the project, not kept, which drove this unit's counts into the
buffer manager's enqueue stage with queue counts up to 320,000 cells and compared every
decision with the admission rule on the exact counts. Not run: the Edge-switch top level,
synthesis and timing; the added select after the subtract is read from the structure.

The previous revision (exact cell counts, saturated outputs): ``make lint`` and ``make elab``
clean; ``make test TB=bmqm CFG=lab`` 15 of 16 runs pass, ``reserve`` fails as listed in the known
failures; ``CFG=edge`` 16 of 16 pass; top-level Lab-min runs counters, obs_exact,
buffer_exhaust, mc_random, slow_port and table_range pass. No run of the suite takes a count
above 32,767, so the assertions check the wide counts and the saturation only below it. Not
run: the Edge-switch top level, synthesis and timing of this revision; the paths above and
its area are read from the RTL's structure, not measured.

This revision (head store, banked one-port descriptor RAM with its write buffer, registered
link writes, cells subtracted from registers): ``make lint`` clean; ``make test TB=bmqm
CFG=lab`` and ``CFG=edge``: 16 of 16 runs pass in each configuration (smoke, random, sameq,
exhaust, errors, reset, bank, claim, mcast, adm, bound, errors_mc, exhaust_mc, reset_mc, rate,
reserve), the bench unchanged: same-cycle enqueue and dequeue for 0, 1, 2 and 3 or more
packets, back-to-back dequeues of one queue, the fixed dequeue latency, o_pd_free and
o_q_pkts every cycle, TBL_QM_QUEUE and TBL_QM_PD under traffic; ``make elab`` clean.
Top-level runs of Lab-min (``make test TB=top CFG=lab``, these runs of it, one build) pass:
random_unicast, incast (MEASURE incast_port0_idle_cycles 0, incast_lost_to_other_ports 0),
dwrr (dwrr_max_share_error 10 basis points), shaper (queue 0, port 5 basis points),
idle_latency (35, 19, 36 and 20 cycles for 64-byte, 1,500-byte, routed 64-byte and routed
1,500-byte frames, as before the head store; at most 40), mc_random, obs_exact (every
watermark and histogram bin against the model's cycle counts), buffer_exhaust and
reset_traffic. Top-level runs of the Edge-switch (``CFG=edge``, one build) that finished:
line_rate (20,000 frames, MEASURE line_rate_zero_drops 0), idle_latency (36, 19, 36 and 19
cycles, as before; at most 40), incast (port 0 idle 0 cycles, 0 frames lost to the other
ports), random_unicast and dwrr (dwrr_max_share_error 16 basis points) pass; shaper, mc_random, obs_exact, buffer_exhaust
and reset_traffic of the Edge-switch had not finished when this was written (not a pass).

Layout, ``make synth-unit UNIT=qm UNIT_STEP=place`` on the first revision of the head store:
not finished. On a machine shared with other layouts (load average 35 to 50 on 8 cores)
synthesis took 55 minutes and the floorplan 20; the floorplan's worst slack, -1,483 ps from
the free list's fill sweep to its output buffer through the free list's write data, which
drives 131 register-file tile pins unbuffered, is not a timing result (the floorplan's repair
is skipped for a unit with more than 64 macros); the macros were placed by the macro array in
4 shelves on a 750 um square die; global placement had started. There is no placed figure of
this design, and none of the revision with the shared decrement. Not run: coverage
measurement, formal proofs of this unit, a measurement of how often the write buffer raises
the hold.

Synthesis (ASAP7 slow corner, no timing at this step): Lab-min, ``make synth-unit UNIT=qm
UNIT_STEP=synth ITA_CFG=lab``: 42,451 cells, 4,663 flip-flops, 24 macros (10
``fakeram7_128x64``, 12 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``), 10,259.5 um2, within
the specification's 60,000 cells and past its aim of 40,000 (17,316 cells before the head
store). Edge-switch, ``make synth-unit UNIT=qm UNIT_STEP=synth``, on the first revision of
the head store (cell counts subtracted per queue, before the shared decrement and the decoded
count cases of this revision): 113,408 cells, 9,087 flip-flops, 130 macros (56
``fakeram7_2048x39``, 74 ``fakeregfile_128x64``), 221,472.7 um2, against 146,556 cells and 704
macros before. The earlier revision's
verification (occupancy outputs, dequeue hold, multicast copies enqueued) was lint and the
top-level runs listed in the buffer manager's chapter. The earlier revisions:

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
