Multicast replicator (MCR)
==========================

The multicast replicator turns one buffered frame into its copies. The buffer manager writes
every frame once; a frame that needs copies is handed to the replicator at its end, after the
buffer manager's own end-of-frame checks. The replicator walks the frame's replication list
(a group), adds the unicast, mirror and copy-to-CPU copies the descriptor asks for, builds one
queue-manager packet per copy (its own packet descriptor, the shared cells, ``mcast`` = 1)
and sends each copy to the buffer manager's enqueue stage, which applies admission to the
copy's destination queue and enqueues it or drops it. Frames are handled strictly in arrival
order and their copies in a fixed order, so the copies reach every port in frame order. Top
module ``ita_mcr`` (``rtl/mcr/``), parameter ``CFG``.

Files: ``ita_mcr_pkg.sv`` (constants, internal types, table layouts), ``ita_mcr.sv`` (top:
frame FIFO, list RAM, table access on the common front end ``ita_ta_front``, events), ``ita_mcr_expand.sv`` (candidate issue and copy
building pipeline).

Which frames come here
----------------------

A descriptor that the buffer manager joins with a frame written without error mark and
without buffer exhaustion, whose action is not ``ACT_DROP``, goes to the replicator when

* its action is ``ACT_GROUP`` (flood, multicast group), or
* its action is ``ACT_FORWARD`` and ``mirror`` or ``copy_cpu`` is set: then the unicast copy
  to ``dst_port`` / ``dst_queue`` is also a copy by reference.

Every other forwarded frame is unicast and is enqueued by the buffer manager itself. A frame
with an error mark, exhausted, or with ``ACT_DROP`` is dropped by the buffer manager and never
reaches the replicator, so no reference and no copy of it ever exists (:doc:`bm`, "Aborted
frames").

Candidates and copy order
-------------------------

Each frame has a list of *candidates*, issued one per cycle in this order:

1. ``ACT_GROUP``: the replication-list entries ``rep_base`` to ``rep_base + rep_len - 1`` of
   ``TBL_MCR_LIST``, in address order (the address wraps at ``CFG.REP_ENTRIES``).
   ``ACT_FORWARD``: one candidate, the unicast copy.
2. The mirror copy, when ``mirror`` is set.
3. The copy to the CPU port, when ``copy_cpu`` is set.

A candidate is *excluded* (no copy, no admission, no counter) when

* it is a list entry, the descriptor's ``excl_src`` is set and the entry's port equals the
  descriptor's ``src_port``; or
* it is a list entry whose port is above ``CFG.NPORTS`` (a port that does not exist).

Every other candidate is a *copy request* to the buffer manager. The copy is built as follows
(``qm_pkt_t``; fields not named are taken from the descriptor and the frame: ``head``,
``ncells``, ``len`` counted by the buffer manager, ``present``, ``off``, ``src_port``,
``trace``, ``trace_id``, ``ts_in`` = ``ts``, ``drop_reason`` = ``DROP_NONE``; ``mcast`` = 1
for every copy):

.. list-table::
   :header-rows: 1

   * - copy
     - port, queue
     - rewrite (``rw``)
     - ``trap_reason``
   * - list entry
     - entry port, descriptor ``dst_queue``
     - the descriptor's ``rw`` with ``vlan_op`` = ``ita_pkg::egress_vlan_op(present[HDR_VLAN0],
       tag VID, entry.untagged)`` (tag VID = 0 when the descriptor's ``prio_tag`` is set, else
       the descriptor's ingress ``vid``), ``vlan_vid`` = entry VID,
       ``routed`` and ``nhop`` from the entry, ``trap_hdr`` = 1 when the entry port is the CPU
       port, else 0
     - ``TRAP_NONE``
   * - unicast (``ACT_FORWARD``)
     - ``dst_port``, ``dst_queue``
     - the descriptor's ``rw`` unchanged
     - the descriptor's, except ``TRAP_COPY`` (it names the CPU copy): ``TRAP_NONE``
   * - mirror
     - ``mir_port``, ``mir_queue``
     - all zero (the frame leaves unedited), except ``trap_hdr`` = 1 when ``mir_port`` is the
       CPU port
     - ``TRAP_NONE``
   * - copy to CPU
     - CPU port, descriptor ``dst_queue``
     - all zero except ``trap_hdr`` = 1
     - the descriptor's (``TRAP_COPY`` from the resolver)

``egress_vlan_op`` gives a list entry's tag operation: an untagged frame gets ``VOP_NONE`` to an
untagged entry and ``VOP_PUSH`` (entry VID) to a tagged one; a frame tagged with a VID other
than 0 gets ``VOP_POP`` to an untagged entry and ``VOP_NONE`` to a tagged one; a priority-tagged
frame gets ``VOP_POP`` to an untagged entry and ``VOP_REWRITE`` (to the entry VID) to a tagged
one.

The priority-tag case of ``egress_vlan_op`` (ingress tag with VID 0 towards a tagged egress:
``VOP_REWRITE``) needs to know that the ingress tag's own VID was 0; the descriptor's ``vid``
is the ingress VLAN (the port's default VID for a priority tag), so the resolver marks a
priority-tagged frame with ``prio_tag`` and the replicator passes VID 0 for it. A
priority-tagged frame's copy to a tagged port thus gets its tag rewritten to the ingress VID,
exactly as a unicast frame to that port does.

Admission per copy and counting
-------------------------------

The replicator does not decide admission itself: each copy request goes to the buffer manager's
enqueue stage, the one place that decides admission for unicast frames and copies alike, one
decision per cycle (:doc:`bm`, "Enqueue stage and admission"). The copy is admitted against its
destination queue with the frame's cell count, exactly as a unicast frame of that size would be, and
then enqueued (``DROP_ADMISSION``: threshold or port limit; ``DROP_NO_DESCRIPTOR``: no free packet
descriptor). The buffer manager answers every request with one result (``mc_copy_res_t``)
``BM_MC_RES_LAT`` = 3 cycles after it took the request; the replicator turns the results into its
events, registered one cycle later:

.. list-table::
   :header-rows: 1

   * - outcome
     - events
   * - copy enqueued
     - ``mc_copy`` (``idx`` = global queue id, ``bytes`` = frame length)
   * - copy dropped
     - ``mc_qdrop`` (``idx`` = global queue id) and ``mc_drop`` (``idx`` = drop reason), both
       with ``bytes`` = frame length; interrupt event ``IRQ_MCR_DROP``
   * - candidate excluded
     - none
   * - frame whose every candidate was excluded (no copy request at all)
     - one ``mc_drop`` with ``DROP_EMPTY_GROUP``, ``bytes`` = frame length;
       ``IRQ_MCR_DROP``

So every copy is counted exactly once (enqueued or dropped), and a frame that leaves no copy
is counted once: by its dropped copies when it had copy requests, else by one
``DROP_EMPTY_GROUP``. Its cells are released in either case (reference counting below). The
buffer manager's own counters (``drop_core``, ``qdrop``) never count a copy. Global queue id =
port x ``CFG.NQUEUES`` + queue.

Reference count
---------------

The frame's cells are shared by all its copies; the count that says when to release them is
kept by the buffer manager with the frame's head cell (:doc:`bm`, "Multicast references").
The replicator's part:

* Every frame sends at least one request to the enqueue stage, and its last request carries
  ``last`` = 1. A frame whose last candidate is excluded (or whose every candidate is) sends a
  request with ``none`` = 1 in place of that candidate: it asks for no copy and is answered
  with a result that has neither ``enq`` nor ``drop`` (except for the all-excluded frame, whose
  ``none`` request carries ``empty`` = 1 and is answered with ``drop`` = 1, ``DROP_EMPTY_GROUP``).
* The enqueue stage counts the copies it enqueued for the frame and, at the ``last``
  request, posts the frame's *final* (head, cells, number of copies enqueued) to the reference
  count. Copies may be read, and their final reads decrement the count, before the final
  arrives: the count is signed and the cells return only when the final has been added and the
  count is zero. A frame with no copy enqueued posts a final of 0 copies and its cells return
  at once.

Pipeline and latency
--------------------

Core cycles, by construction.

.. list-table::
   :header-rows: 1

   * - path
     - latency
   * - frame taken from the buffer manager (``i_frm.vld`` and ``o_frm_rdy``) to its first
       copy request on ``o_copy`` (idle replicator)
     - **3**: the frame FIFO shows it one cycle later, its first candidate reads the list RAM
       in that cycle, the copy is built from the entry in the next and registered
   * - copy request taken (``o_copy.vld`` and ``i_copy_rdy``) to the enqueue on QM
     - **3** (the buffer manager's enqueue stage)
   * - copy request taken to its result ``i_res``
     - **3** (``BM_MC_RES_LAT``)
   * - result to the event outputs
     - **1**
   * - throughput
     - one candidate per cycle, the next frame's first candidate in the cycle after the
       previous frame's last; the pipeline stalls while the buffer manager does not take a
       request (``i_copy_rdy`` low) and for one cycle when a table read of the list claims the
       list RAM
   * - reset release to ``o_init_done``
     - ``CFG.REP_ENTRIES`` + 1 (the list RAM sweep; Edge-switch 4,097, Lab-min 33)

Stages: **F** frame FIFO (``MCR_FRM_D`` = 4 frames, first-word-fall-through); **C0** candidate
issue: the head frame's candidate index, the list RAM address (a 12-bit register that starts
at ``rep_base`` and counts up), the frame popped with its last candidate; **C1** list entry
from the RAM, exclusion, ``egress_vlan_op``, the copy's ``qm_pkt_t``; **C2** the request
register on ``o_copy``. Every stage advances only when C2 is empty or its request is taken.
The multicast target needs 8 copies of a 256-byte frame (one per 55 cycles on port 0 at
25 Gb/s): 8 candidates in 55 cycles, shared with the unicast requests through the enqueue
stage's round robin.

Order
-----

Frames leave the buffer manager's join in arrival order, the frame FIFO and the pipeline keep
that order, and the enqueue stage takes the replicator's requests in order: every copy of
frame *n* reaches the queue manager before any copy of frame *n* + 1, so the copies in each
queue are in frame order. A unicast frame waits at the buffer manager's join while a frame
of its source port that came before it is in the replicator, so frames from one ingress port
to one egress queue leave in arrival order, copies and unicast frames alike (:doc:`bm`,
"Hazards and how they are resolved", Order). Order between frames of different ingress ports
is not kept.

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
   * - ``i_frm``, ``o_frm_rdy``
     - in / out
     - ``mc_frame_t``, 1
     - frame from the buffer manager (head cell, cells, counted length, descriptor),
       valid/ready; ``o_frm_rdy`` is a register (the frame FIFO has room)
   * - ``o_copy``, ``i_copy_rdy``
     - out / in
     - ``mc_copy_req_t``, 1
     - copy request to the buffer manager's enqueue stage, valid/ready; ``o_copy`` is a
       register, ``i_copy_rdy`` combinational in the buffer manager
   * - ``i_res``
     - in
     - ``mc_copy_res_t``
     - result of each request, ``BM_MC_RES_LAT`` = 3 cycles after it was taken, in order
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_MCR_LIST``, ``TBL_MCR_STATUS``); ``o_ta_rsp`` all zero between
       responses
   * - ``o_evt_copy``, ``o_evt_qdrop``, ``o_evt_drop``
     - out
     - ``cnt_evt_t``
     - ``evt.mc_copy``, ``evt.mc_qdrop``, ``evt.mc_drop``
   * - ``o_irq_drop``
     - out
     - 1
     - interrupt event pulse ``IRQ_MCR_DROP`` (with each ``mc_drop`` event)
   * - ``o_init_done``
     - out
     - 1
     - list RAM sweep finished

Types (``ita_pkg``, replicator section):

* ``mc_frame_t``: ``vld``; ``head`` (``cell_ptr_t``); ``ncells``; ``len`` (counted);
  ``desc`` (``pkt_desc_t``, as joined).
* ``mc_copy_req_t``: ``vld``; ``last`` (last request of the frame); ``none`` (no copy, only
  the frame's end); ``empty`` (with ``none``: no candidate of the frame was a copy request);
  ``port``, ``queue``; ``pkt`` (``qm_pkt_t`` of the copy; with ``none`` only ``head``,
  ``ncells`` and ``len`` are meaningful).
* ``mc_copy_res_t``: ``vld``; ``enq`` (copy enqueued); ``drop`` (copy dropped, or the
  all-excluded frame); ``reason`` (``drop_reason_e``); ``qid`` (global queue id); ``bytes``.

Tables
------

Layouts are packed structs in ``ita_mcr_pkg``, bit 0 first in the 128-bit table data; other
bits read 0 and are ignored on a write. A response comes two cycles after the access is
served; an index out of range, or a write to ``TBL_MCR_STATUS``, answers ``err`` = 1. A new
request replaces a pending one.

.. list-table::
   :header-rows: 1

   * - table
     - index
     - access
     - data
   * - ``TBL_MCR_LIST`` (0x40)
     - entry, 0 to ``CFG.REP_ENTRIES`` - 1
     - read, write
     - ``mcr_entry_t``: bits 3:0 egress port, bit 4 untagged (the copy leaves without the
       outer tag), bits 16:5 egress VID, bit 17 routed (L3 copy: the editor applies the next
       hop's rewrite half), bits 29:18 next hop. A write is served at once (the list RAM's
       write port is the table's alone); a read in a cycle without a candidate issue, and
       after ``TA_CLAIM_WAIT`` = 16 cycles it stalls the candidate issue for one cycle: at
       most 19 cycles from request to response
   * - ``TBL_MCR_STATUS`` (0x41)
     - 0
     - read
     - ``mcr_ta_status_t``: bits 7:0 frames in the frame FIFO, bit 8 a frame in the
       pipeline (C0 to C2), bit 9 init done, bits 47:16 frames taken (wraps), bits 79:48 copy
       requests sent (``none`` requests not counted; wraps), bits 111:80 frames whose every
       candidate was excluded (wraps). Served at once

A list entry written while frames use it: a candidate issued before the write's cycle reads
the old entry, one issued after it the new one; software changes a group in use by writing
a new list elsewhere and then the group's ``rep_base`` / ``rep_len`` (resolver chapter).

Init sweep
----------

After reset the list RAM is written with zeros (port 0, tagged, VID 0), one entry per cycle;
``o_init_done`` rises one cycle after the last. Frames are not taken before (``o_frm_rdy``
low). The counters of ``TBL_MCR_STATUS`` reset to zero.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - width x depth
     - ports
     - access rate
   * - replication list
     - 30 x 4,096 (Lab-min 30 x 32, flops)
     - one read, one write (``ita_ram_1r1w``)
     - read: one candidate, else a table read; write: table writes and the sweep
   * - frame FIFO
     - ``$bits(mc_frame_t)`` x 4
     - flops (``ita_sync_fifo``)
     - one push, one pop

Assertions
----------

An ``ACT_GROUP`` frame has ``rep_len`` not zero; a frame from the buffer manager is a
multicast kind (group, or forward with mirror or copy); no frame before the init sweep;
results come in request order, one per request, at the fixed latency (a shadow FIFO of the
requests), a result of a ``none`` request has no ``enq`` and drops only for ``empty``; a
copy request's port and queue are in range and its ``pkt.mcast`` is set; the frame FIFO
never overflows; the table response two cycles after service.

Known limitations
-----------------

* A group larger than the frame rate allows (many candidates per frame while frames keep
  arriving) makes the frame FIFO fill; the buffer manager's join then waits, and the input
  back-pressures the ingress, as for any other stall of the buffer manager.

Verification status
-------------------

Run in this revision:

* Lint (Verilator ``-Wall`` on both tops and on ``ita_mcr`` alone, slang on both tops) and
  Verible's format check of this unit's files: clean.
* The multicast target, Edge-switch (the run ``mc_target`` of ``make test TB=top CFG=edge``,
  written by another engineer; started by hand from that build with the run's plusargs, seed
  73, 2,000 frames): port 0 sent 256-byte frames at line rate with the 25GbE spacing for a
  group of all eight ports; 0 ingress drops, 16,000 copies delivered, 0 copies lost, every
  copy checked per port in frame order and byte for byte, the counters exact: passed.
* The top-level ``mc_random`` (random unicast, flood, group, mirror and copy-to-CPU traffic
  with back-pressure and pause, against the model), Lab-min, started by hand from the build of
  ``make test TB=top CFG=lab``: seed 43 with 1,500 frames passed; seed 53 with 1,500 frames
  (the registered run) failed in the bench's scoreboard; every counter, the replicator's
  included, equal to the model's and every cell free at quiescence in both runs. The failure
  is located in the scoreboard, not in this unit (next item).
* ``make test TB=top CFG=lab`` (the unicast runs registered at that time, which also flood):
  passed.
* The priority-tag rule of the list entry's tag operation (the descriptor's ``prio_tag``),
  this revision: lint (Verilator ``-Wall`` and slang on both tops) and ``make elab`` of both
  configurations clean. The top-level ``edits``, Lab-min (started by hand from the build of
  ``make test TB=top CFG=lab``, seed 59, 800 frames) failed: its 10 errors are all
  priority-tagged flooded frames whose copies to tagged ports carry the rewritten tag (the
  ingress VID) while the reference model still keeps the priority tag (the former rule); the
  model has to take the rule above.
* ``mc_random``, Lab-min, seed 53, located. The failing frames (ids 112, 215, 495, 921 among
  them) have a list entry for the CPU port (queue 0 or 1), a mirror copy to the CPU port in
  queue 3 and a copy to the CPU. Display probes in a copy of the tree (the replicator's
  ``o_copy`` when taken, the queue manager's enqueues and dequeues of the CPU port, the
  scoreboard's choice for each CPU-port frame) showed, for each such frame, the requests in
  the order of `Candidates and copy order`_ (list entries, the mirror copy to queue 3 with
  trap reason 0, the copy to the CPU with ``TRAP_COPY``), enqueued in that order, as the
  model predicts; the CPU port then dequeued queue 3 first. The list entry's and the mirror
  copy's frames on the CPU port are byte for byte the same (the trap header with reason 0,
  the frame unedited), and the scoreboard took the mirror copy's frame for the list entry in
  queue 0; the copies it then had to skip in queue 0 came later as out-of-order errors, and
  the list entry's frame was compared with the copy to the CPU (byte 0: 0 where 6 was due).
  The scoreboard now takes each CPU-port frame for its copy in the queue of its dequeue (the
  verification chapter, "Scoreboard"). With it, on a build of the committed tree with the
  changed scoreboard and tests (each run by its make target): ``make test TB=top CFG=lab``,
  19 of 19 runs passed, among them ``mc_random`` (seed 53: 0 errors, 435 CPU-port frames
  taken by their queue, 80 copies to the CPU, all received with ``TRAP_COPY``),
  ``mc_random_s2`` (seed 101: 98), ``mc_random_s3`` (seed 103: 101) and
  ``mc_random_mircpu`` (seed 107, the mirror port on the CPU port: 58; 388 CPU-port frames
  taken by their queue); ``edits`` among them passed too (the priority-tag item above).
  Edge-switch: ``mc_random`` (131 copies to the CPU),
  ``mc_random_mircpu`` (155; 730 CPU-port frames taken by their queue) and ``mc_target`` (0
  ingress drops, 16,000 copies delivered, 0 lost), ``mc_random_s2`` (157) and
  ``mc_random_s3`` (157) passed, every cell free and every counter equal at the end; in none
  of these Edge-switch runs but ``mc_random_mircpu`` is the mirror port the CPU port. Not run
  on this build: the other Edge-switch runs of ``make test TB=top``.
* A deliberate test bug, applied to a copy of the tree (never a switch in the design): the
  copy to the CPU sent to queue ``dst_queue`` xor 1. Lab-min ``mc_random`` (seed 53) failed
  on it from its first such frame, by the scoreboard's queue check on the CPU port ("left
  from queue 2, predicted in queue 3").
* Not run: a unit testbench of the replicator (none exists yet); coverage; formal proofs. The
  claim of a table read of the list under a candidate read in every cycle is not exercised by
  any run.

