Buffer manager (BM)
===================

The buffer manager joins the parser's words with the resolver's descriptors, writes every
frame into 64-byte cells as its words arrive, decides at the frame's end whether it is
dropped, enqueued as a unicast frame or handed to the multicast replicator, decides admission
for every unicast frame and every copy in one enqueue stage, serves the editor's cell reads,
frees unicast cells as they are read and multicast frames when their reference count reaches
zero. It owns the packet buffer, the two free lists, the link RAM (cell -> next cell of its
frame) and the reference RAM. Top module ``ita_bm`` (``rtl/bm/``), parameter ``CFG``.

Files: ``ita_bm_pkg.sv`` (constants, internal types, table layouts), ``ita_bm.sv`` (top:
input slice, frame-record and descriptor FIFOs, trace taps, event merge),
``ita_bm_store.sv`` (cell storage: banks with their access select, free lists, link RAM,
the cell shadow assertions), ``ita_bm_release.sv`` (return of cells: walk queue, reference
counts, release queue, walker), ``ita_bm_align.sv`` (frame realignment),
``ita_bm_write.sv`` (cell collection, allocation, linking, frame records), ``ita_bm_arb.sv``
(bank arbiter), ``ita_bm_rd.sv`` (cell read pipeline), ``ita_bm_admit.sv`` (join),
``ita_bm_order.sv`` (order per source port between unicast frames and copies, `Hazards and
how they are resolved`_, Order),
``ita_bm_enq.sv`` (enqueue stage: round robin, admission decision), ``ita_bm_adm_cfg.sv``
(admission configuration and its tables), ``ita_bm_ref.sv`` (reference counts, final FIFO),
``ita_bm_walk.sv`` (the walker of cell chains), ``ita_bm_ta.sv`` (table access of the cells,
links and status, on the common table-access front end ``ita_ta_front``: capture, pending
flag, claim from ``BM_TA_WAIT`` cycles after the capture, response two cycles after the
access), ``ita_bm_hold.sv`` (read hold towards the editor, wait bounds). The free lists and
the RAM-sized queues are the common cell ``ita_ram_fifo`` (first-word-fall-through FIFO on a
one-read one-write RAM, with an optional fill sweep for free lists); the trace taps are
registered by the common cell ``ita_tap_reg``.

Function
--------

* **Cells.** A cell is 64 bytes: one core word on Edge-switch, four 128-bit core words on
  Lab-min. In both configurations a bank holds one cell per RAM address, in four one-port
  RAMs of 128 bits side by side (RAM q holds bytes 16q to 16q+15 of every cell), and a cell
  is written in one bank access: on Lab-min the writer collects the first three words of a
  cell in registers and writes the whole cell with its last word (or with the frame's last
  word, see "Write first, admit at the end"). A cell read reads one core word: on Lab-min the
  one RAM of that word, on Edge-switch all four. A cell pointer (``cell_ptr_t``) uses the low
  ``log2(CFG.NCELLS)`` bits: the top one of them is the bank, the others the cell index in
  the bank (the RAM address); the bits above are zero.
* **Two banks**, one-port each, each with its own free list. Every cell write is the write of
  a new cell and goes to a bank the cell reads do not use in that cycle; with both banks free
  of reads, to the bank with more free cells (the comparison of the previous cycle's counts).
  So the buffer takes one cell write and one cell read in every cycle, the architecture's
  budget, on both configurations: on Lab-min a cell write needs a bank in one cycle of four.
* **Join.** Descriptors arrive from the resolver at fixed latency, in frame order, without a
  ready; they wait in the descriptor FIFO (``ita_pkg::DESC_CREDITS`` = 32 entries). The parser
  holds one credit per entry; ``o_res_credit`` returns one when a descriptor leaves the FIFO.
  Frames arrive in the same order; there are no tags. The join takes the oldest written frame
  and the oldest descriptor together and asserts that they belong together: the descriptor's
  source port equals the port the frame acts as (from its start-of-frame metadata: the
  source port, or for a pipeline-inject frame the ingress port its inject header names, as in
  the resolver's descriptor), and for a frame without
  error mark the descriptor's length equals the length counted from the words.
* **Realignment.** A frame may start on any 8-byte lane of a core word and share a word with
  the previous frame's tail. Cell word k of a frame that starts on lane L is lanes L..NL-1 of
  its input word k and lanes 0..L-1 of input word k+1: one lane funnel over {current word,
  previous word of the frame (carry register)}, shifted by L lanes; no byte shifter. A frame
  that starts on lane 0 passes its words through. When a frame's last input word holds bytes
  at or past lane L, that word gives two cell words: it takes two cycles in the aligner (the
  flush cycle), and the input waits one cycle. A word that ends one frame and starts the next
  ends the first and loads the carry for the second in the same cycle.
* **Write first, admit at the end.** Each cell is written as soon as its words are there.
  A cell word that is not the last of its cell (Lab-min: words 0 to 2) goes into the collect
  register of its position in the cycle it arrives, without a bank access. The cell's last
  word (word 3, or the frame's last word when the frame ends inside the cell) asks the bank
  arbiter for the write; in the cycle it is granted the cell is taken from the granted bank's
  free list, the collected words and this word are written in that one access, and the link
  entry of the frame's previous cell is written (link[previous] = new). A frame's last cell
  that ends before its word 3 writes only the RAMs of the words it has. The frame's last cell
  word pushes a frame record (head cell, cell count, exhaustion flag, counted length, source
  port, error marks) into the frame record FIFO (32 entries). On Edge-switch every cell word
  is a cell's last word and the collect registers do not exist.
* **Join.** When a frame record and a descriptor are both at their FIFO heads, the frame
  is dropped with exactly one reason, in this order of precedence, or passed on:

  .. list-table::
     :header-rows: 1

     * - condition
       - outcome
     * - error mark on the last word, truncation
       - drop ``DROP_OVERSIZE``
     * - error mark on the last word, MAC error
       - drop ``DROP_MAC_ERROR``
     * - descriptor action ``ACT_DROP``
       - drop, the descriptor's ``drop_reason``
     * - no free cell in both banks when a cell was needed (the rest of the frame was
         discarded, not written)
       - drop ``DROP_BUF_EXHAUSTED``
     * - ``ACT_GROUP``, or ``ACT_FORWARD`` with ``mirror`` or ``copy_cpu``
       - multicast: handed to the replicator (``o_mc_frm``), see `Multicast references`_
     * - ``ACT_FORWARD`` otherwise
       - unicast: a request to the enqueue stage, see `Enqueue stage and admission`_

  These drops are the join's; they are counted on ``o_evt_drop_core`` (``idx`` = drop
  reason, ``bytes`` = counted length) and, for an exhausted frame of action ``ACT_FORWARD``
  (mirrored or copied or not), also on ``o_evt_qdrop`` against its destination queue (``idx``
  = global queue id = port x ``NQUEUES`` + queue). An exhausted ``ACT_GROUP`` frame has no
  single queue and is counted on ``o_evt_drop_core`` only. The join takes one frame per cycle;
  it waits while its outcome cannot go on (enqueue stage busy with a request of the
  replicator, replicator's frame FIFO full, walk queue full; never on the release queue,
  below), a unicast frame also while a frame of its source port that came before it is in the
  replicator (`Hazards and how they are resolved`_, Order), and a join drop also waits in a
  cycle in which the enqueue stage decides a unicast request (the two drop sources share the
  event outputs; at most two cycles).
* **Drops of the editor.** The editor's drop events (``i_evt_drop_ped``) pass to
  ``o_evt_drop_core`` in cycles without a BM drop; in a cycle with one,
  ``o_evt_drop_ped_busy`` is high and the editor holds its event. ``o_irq_exhausted`` and
  ``o_irq_no_pd`` pulse with a drop of that reason (join or enqueue stage; copies included).
* **Freeing.** A dropped frame with cells goes to the walk queue (``BM_WALK_D`` = 16 frames);
  a multicast frame whose reference count reaches zero goes to the release queue
  (`Multicast references`_). The walker takes frames from both queues, alternating when both
  hold one, and pushes their cells back into the free lists, following the link RAM, in two
  steps per cell: the link read of the cell (not for a frame's last cell) in a cycle the link
  RAM read port is free, then the push in a cycle the free-list push port of the cell's bank is
  free. One cell per cycle when both are free; a one-cell frame needs no link read. A unicast
  cell is freed by the read that carries ``free`` (the editor sets it on the last read of each
  cell of a unicast frame): it enters its bank's free list one cycle after the request. The
  walker's waits are bounded (`Wait bounds`_).

Enqueue stage and admission
---------------------------

One enqueue stage (``ita_bm_enq``) decides admission and drives the queue manager's one
enqueue per cycle, for the unicast frames of the join and for the copies of the replicator
(``i_mc_copy``). It takes at most one request per cycle:

* **Round robin.** When both the join's unicast request and a copy request wait, they take
  turns (the one not taken last goes); a lone request goes at once. The two are then of
  different source ports: a unicast frame does not request while a frame of its port is in the
  replicator (`Hazards and how they are resolved`_, Order). The unicast line-rate
  target needs at most one request in 2 cycles on average (64-byte frames on eight ports:
  one frame per 2.1 cycles) and the multicast target 8 copies in 55 cycles, so each side keeps
  its rate.
* **Pipeline.** Cycle g: the request is taken (``o_mc_copy_rdy`` / the join pops) into stage
  1. Stage 1 (g+1): the queue's occupancy, reserve and alpha and the port's occupancy and
  limit are selected; the threshold is formed. Stage 2 (g+2): the decision, registered:
  ``o_enq`` (QM) valid in g+3 for an admitted frame or copy, the drop events and, for a copy,
  the result ``o_mc_res``, also in g+3 (``BM_MC_RES_LAT`` = 3); a dropped unicast frame
  pushes the walk queue and a frame's final the final FIFO in g+2. The decision of every request
  counts every earlier admitted one: the occupancy from QM (``i_q_cells``, ``i_port_cells``,
  which count an enqueue from the cycle after it) is corrected in stages 1 and 2 for the two
  enqueues that QM does not count yet, and the free packet descriptors (``i_pd_free``) for the
  enqueue of the previous cycle.
* **Decision**, for a request of *n* cells to queue *q* of port *p* (a copy counts the whole
  frame's cells against its own queue):

  .. code-block:: text

     occ    = cells of queue q (QM's count, corrected as above)
     pocc   = cells of all queues of port p (likewise)
     F      = free cells of both banks (two cycles before the decision)
     S      = F - RESERVE_SUM when F > RESERVE_SUM, else 0        (shared free cells)
     dyn_ok = ALPHA[q] == 0                                       (threshold off)
           or ALPHA[q] in 1..10 and occ < S x 2^(ALPHA[q] - 7)   (1/64 .. 8)
           (ALPHA[q] in 11..15: closed, dyn_ok = 0)
     adm    = (occ + n <= RESERVE[q] or dyn_ok)
              and (not PLIM_EN[p] or pocc + n <= PLIM[p])
     adm and a free packet descriptor    -> enqueue
     not adm                             -> drop DROP_ADMISSION
     adm, no free packet descriptor      -> drop DROP_NO_DESCRIPTOR

  ``S x 2^k`` is a shift (right for k < 0, left for k > 0); there is no divide. ``RESERVE_SUM``
  is the sum of all queues' reserves, kept in a register and updated on each write of
  ``TBL_BM_QADM``: the shared pool is the buffer less every reserve, used or not, so the
  shared pool never takes a reserved cell. A queue below its reserve is admitted whatever the
  shared pool holds. QM's counts are exact and can exceed the buffer (copies of a multicast
  frame count its cells once each); QM gives them (``adm_cells_t``, 18 bits) saturated at
  ``qm_adm_sat`` (Edge-switch 262,143, above 8 x 16,384 and the largest reserve and limit,
  32,767; Lab-min 65,535; chapter "Queue manager", Occupancy), so a saturated ``occ`` or ``pocc`` fails each
  test as the exact one does and every decision is the exact count's, for every ``ALPHA``,
  ``RESERVE`` and ``PLIM``. The stage adds and compares in 19 bits (the saturated count and
  two forwarded frames), three more than a 15-bit count needs: one more level each way of the
  carry tree in each add and in the reserve and port compares (the threshold compare had 18
  bits), read from the structure, not synthesized.
* **Reset state.** After reset every queue has ``ALPHA`` = 7 (alpha = 1) and ``RESERVE`` = 1
  cell, so ``RESERVE_SUM`` is the number of queues (Edge-switch 72 cells, Lab-min 20), and
  every port has no limit (``PLIM_EN`` = 0). Why these values:

  - *Thresholds on.* With the thresholds off a single congested queue (a paused or slow port,
    an incast) holds cells until the buffer is exhausted, and then every frame being written,
    to any port, is dropped mid-frame (``DROP_BUF_EXHAUSTED``). A shared-buffer switch should
    not let one congested port do that out of reset, so the dynamic threshold is on.
  - *Alpha 1.* A queue is admitted while it holds fewer cells than the shared free cells
    ``S``. One congested queue settles at about half of the shared pool and leaves the other
    half free for every other queue; *k* congested queues settle at about ``1/(k+1)`` of it
    each, and always leave ``1/(k+1)`` free. A smaller alpha (1/2: a third for one queue)
    isolates more but absorbs smaller bursts into a congested queue; a larger one (2: two
    thirds) leaves less for the frames still being written, which hold cells before their
    admission (write first, admit at the end) and, with the buffer nearly full, are the ones
    exhaustion would take. Alpha 1 is a power of two (no shift) and needs no knowledge of
    the traffic.
  - *Reserve of one cell.* A frame of at most 64 bytes (a minimum-size frame) to an empty
    queue is admitted whatever the shared pool holds, so control traffic to an idle queue is
    not lost to other queues' congestion. Larger reserves cost shared buffer on every queue:
    Lab-min's 256 cells would lose most of their pool to a reserve of one largest frame (32
    cells) per queue; one cell per queue keeps ``RESERVE_SUM`` at 0.4 % of the Edge-switch's
    buffer and 7.8 % of Lab-min's.
  - *No port limit.* A port limit bounds a port whose several queues are congested (with
    alpha 1, *k* queues of one port together hold up to ``k/(k+1)`` of the shared pool); its
    value depends on the port's role, so it is left to software (the incast run sets one).

  Software that wants every frame admitted while cells last (the earlier reset state) writes
  ``ALPHA`` = 0 and ``RESERVE`` = 0 to every queue; the ``buffer_exhaust`` run does this to
  reach exhaustion in the middle of a frame.
* **Outcomes.** A unicast frame dropped here goes to the walk queue and is counted on
  ``o_evt_drop_core`` and ``o_evt_qdrop`` (its queue). A dropped copy only answers the
  replicator (``o_mc_res``: ``drop``, reason, queue): the replicator counts it
  (``mc_qdrop``, ``mc_drop``), and its cells stay with the frame's other copies. An enqueued
  copy answers ``enq``. A copy request with ``none`` asks for no decision (no enqueue, no
  drop): it only ends the frame.
* **Frame end of a multicast frame.** The stage counts the copies it enqueued for the frame
  in progress (the replicator's requests come frame by frame); at the request with ``last``
  it posts the frame's final (head, cells, copies enqueued) to the final FIFO
  (``BM_FIN_D`` = 8 entries) of the reference count. A copy request is taken only while the
  final FIFO has room for the finals in flight.
* **Configuration** by ``TBL_BM_QADM`` (per queue) and ``TBL_BM_PADM`` (per port), state by
  ``TBL_BM_ADM`` (`Tables`_).

Multicast references
--------------------

A multicast frame is written once, like every frame. Its copies share its cells; a reference
count held with its head cell, in the reference RAM (one entry per cell, indexed by the head
cell's pointer, two RAMs by bank), says when the cells go back.

* **Entry.** ``{final, count, ncells}``: ``final`` = the number of copies has been added;
  ``count``, signed, ``ref_w(CFG)`` + 1 bits (``ref_w`` = bits of ``REP_ENTRIES`` + 2, the
  largest number of copies: Edge-switch 13, Lab-min 6); ``ncells`` of the frame, ``fcell_w(CFG)``
  bits (written with the final). Every entry is
  ``{0, 0, -}`` after the init sweep and after each release.
* **Dereference.** The editor's last read of a copy carries ``deref`` = 1 and ``head`` = the
  frame's head cell: count - 1.
* **Final.** The enqueue stage's final for the frame: count + copies enqueued, ``final`` = 1.
* **Release.** When an update leaves ``final`` = 1 and ``count`` = 0, the entry returns to
  ``{0, 0}`` and the frame (head, ncells) is pushed into the release queue: the walker returns
  its cells (the frame's cell chain through the link RAM, in idle link-RAM slots, see
  "Freeing" under `Function`_).
* **Why the count is right.** Copies are enqueued as admission decides them, one by one, and a
  copy may be read to its end, and dereferenced, before the enqueue stage has decided the
  frame's other copies. Dereferences that come before the final take the count below zero;
  the final adds the number of copies actually enqueued, each of which dereferences exactly
  once; so the count reaches zero with ``final`` set exactly once, at the last of the frame's
  dereferences or at the final, whichever comes last. A frame whose copies were all dropped or
  excluded posts a final of 0 and is released at once. Asserted: a dereference never finds
  ``final`` = 1 with count <= 0 (more dereferences than copies), a final never finds
  ``final`` = 1 (two finals), the count stays within +-(largest number of copies), and
  (simulation only) a shadow live bit per head cell: set at the hand-over to the replicator,
  cleared at the release; no dereference or final of a head that is not live, no hand-over of
  a live head.
* **Pipeline.** One update per cycle, a read-modify-write on the reference RAM: read in cycle
  t, add and compare in t+1 with the entry written back in t+1, forwarded to an update of the
  same head in t+1; a release pushes the release queue in t+2. A dereference (a cell read
  request) always has the update slot of its cycle; a final takes a cycle without a cell read
  request carrying ``deref``. A final that waited ``BM_W_WAIT`` = 16 cycles raises the read
  hold and goes in the cycle without a read that the hold makes (`Wait bounds`_).
* **Release queue bound.** A release cannot wait (it comes from a cell read). The release
  queue has as many entries as the buffer has cells (``bm_rel_d(CFG)`` = ``CFG.NCELLS``:
  Edge-switch 16,384, Lab-min 256). Every frame handed to the replicator and not yet released
  (a *live* multicast frame) and every frame in the release queue holds its head cell, which
  returns to its free list only after the walker has taken the frame from the release queue;
  two such frames never share a head cell. So live multicast frames plus release-queue entries
  never exceed ``CFG.NCELLS``, a release always finds an entry, and the join hands a
  multicast frame to the replicator without looking at the release queue: the number of live
  multicast frames is bounded only by the buffer (admission and exhaustion). Asserted: the
  release queue is never pushed full (``a_rel_overflow``), and live frames plus queued
  releases stay within ``CFG.NCELLS`` (``a_rel_bound``). An entry keeps the head cell and the
  cell count at the configuration's widths (``cptr_w(CFG)`` + ``fcell_w(CFG)`` bits).
* **Why not a drop.** A smaller queue with a drop (a counted reason) of a multicast frame at
  the join when it is full would save the queue's RAM, but it would drop frames while the
  buffer still has room, for a limit the specification does not have; the bound above costs
  no frame. The queue is a RAM FIFO (``ita_ram_fifo``) of 22 x 16,384 bits on Edge-switch,
  about 4 % of the packet buffer's bits, and 14 x 256 on Lab-min.
* **Unicast frames** keep freeing their cells as they are read (``free``); a copy (``mcast``
  = 1) never sets ``free``.

Aborted frames
--------------

References are taken at the hand-over to the replicator, which comes after the join's
end-of-frame checks. A frame with a MAC error or truncation mark on its last word, or with
``ACT_DROP``, or exhausted in its middle (a cell was needed and no bank had one; the rest of
the frame is taken without a write), is dropped at the join whatever its action: its cells
(those written) go to the walk queue, it is counted once on ``o_evt_drop_core`` with its
reason (``DROP_OVERSIZE``, ``DROP_MAC_ERROR``, the descriptor's, ``DROP_BUF_EXHAUSTED``), no
reference count entry of it is ever touched and no copy of it exists. This holds for a
multicast frame (group, mirror, copy to CPU) exactly as for a unicast one: a tuser error on the
last beat of a multicast frame, after all its cells were allocated, releases every cell and
leaves no copy; so does exhaustion in the middle of a multicast frame.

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
   * - ``i_vld``, ``o_rdy``, ``i_data``, ``i_ctl``
     - in / out / in / in
     - 1, 1, ``[CORE_W]``, ``core_ctl_t``
     - words from the parser; ``o_rdy`` is a register (two-entry input slice)
   * - ``i_desc_vld``, ``i_desc``
     - in
     - 1, ``pkt_desc_t``
     - descriptor from the resolver, no ready
   * - ``o_res_credit``
     - out
     - 1
     - pulse: one descriptor FIFO entry freed (to the parser)
   * - ``o_enq``
     - out
     - ``enq_req_t``
     - enqueue to QM (unicast frames and copies), at most one per cycle, no ready
   * - ``i_pd_free``
     - in
     - ``pd_cnt_t``
     - QM's free packet descriptors
   * - ``i_q_cells``, ``i_port_cells``
     - in
     - ``adm_cells_t [total_queues]``, ``adm_cells_t [all_ports]``
     - QM's cells per global queue and per port (enqueued, not yet dequeued), saturated at
       ``qm_adm_sat``, for admission
   * - ``o_buf_used``
     - out
     - ``cell_cnt_t``
     - used cells of the buffer (``CFG.NCELLS`` less both free counts), a register (to OBS)
   * - ``o_mc_frm``, ``i_mc_frm_rdy``
     - out / in
     - ``mc_frame_t``, 1
     - multicast frame to the replicator, valid/ready (`Multicast references`_)
   * - ``i_mc_copy``, ``o_mc_copy_rdy``
     - in / out
     - ``mc_copy_req_t``, 1
     - copy request from the replicator, valid/ready; ``o_mc_copy_rdy`` is combinational
       (round robin with the join's unicast request, room in the final FIFO)
   * - ``o_mc_res``
     - out
     - ``mc_copy_res_t``
     - result of each copy request, ``BM_MC_RES_LAT`` = 3 cycles after it was taken
   * - ``i_rd_req``
     - in
     - ``cell_rd_req_t``
     - cell read from the editor, at most one per cycle, no ready; ``deref`` with ``head``
       on the last read of a multicast copy
   * - ``o_rd_rsp``, ``o_rd_data``
     - out
     - ``cell_rd_rsp_t``, ``[CORE_W]``
     - response (``port`` and ``last`` of the request, ``next`` = link entry of the cell read)
       and the word, ``BM_RD_LAT`` = 3 cycles after the request, from registers
   * - ``o_rd_hold``
     - out
     - 1
     - read hold to the editor, a one-cycle pulse from a register, at least ``BM_HOLD_GAP``
       = 32 cycles from one to the next: in the cycle after it, ``i_rd_req.vld`` must be low
       (the editor asserts it). See `Read hold`_
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_BM_CELL``, ``TBL_BM_LINK``, ``TBL_BM_STATUS``, ``TBL_BM_QADM``,
       ``TBL_BM_PADM``, ``TBL_BM_ADM``); ``o_ta_rsp`` is all zero between responses
   * - ``o_evt_qdrop``, ``o_evt_drop_core``
     - out
     - ``cnt_evt_t``
     - queue drops, pipeline drops (BM's and the editor's)
   * - ``i_evt_drop_ped``, ``o_evt_drop_ped_busy``
     - in / out
     - ``cnt_evt_t``, 1
     - the editor's drop event, held by the editor while busy
   * - ``o_irq_exhausted``, ``o_irq_no_pd``
     - out
     - 1
     - interrupt event pulses (``IRQ_BM_EXHAUSTED``, ``IRQ_BM_NO_PD``)
   * - ``o_cap_tap``, ``o_cap_data``
     - out
     - ``cap_tap_t``, CFG.CORE_W
     - capture tap, wires only: each cell word as the writer takes it from the aligner
       (``wvld``, ``wfirst``, the word) and each join with its descriptor, counted length,
       error and exhaustion marks (chapter "Observability unit", capture buffer)
   * - ``o_init_done``
     - out
     - 1
     - init sweep finished

Pipeline and latency
--------------------

All figures are core cycles, fixed by construction. No make target measures them yet; the
debug bench of the RTL work printed the two enqueue figures (see `Verification status`_).

.. list-table::
   :header-rows: 1

   * - path
     - latency
   * - cell read request (``i_rd_req.vld``) to ``o_rd_rsp.vld`` / ``o_rd_data``
     - **3** (``BM_RD_LAT``), every request, asserted (``a_fixed_latency``)
   * - last word taken (``i_vld & o_rdy``) to ``o_enq.vld``, descriptor already there,
       enqueue stage free
     - **5**; **6** when the last word needs a flush cycle; longer while a write is held back
       by a read (each cell write at most ``BM_CLAIM_MAX`` = 96 cycles, see `Wait bounds`_)
   * - descriptor (``i_desc_vld``) to ``o_enq.vld``, frame already written
     - **4** (join in the cycle the descriptor shows at the FIFO head, stage 1, stage 2, the
       output register)
   * - join to ``o_res_credit`` and to a join drop event
     - **1** (registered)
   * - join of a multicast frame to ``o_mc_frm.vld``
     - **0** (``o_mc_frm`` is combinational on the FIFO heads; the join pops when
       ``i_mc_frm_rdy``)
   * - copy request taken to ``o_enq.vld`` and ``o_mc_res``
     - **3**
   * - dereference (cell read with ``deref``) to the release-queue push; final to it
     - **2**; **2** from the cycle the final takes the update slot
   * - ``o_res_credit`` to the parser's next result using it
     - the parser's
   * - reset release to ``o_init_done``
     - cells_per_bank + 1 (Edge-switch 8,193; Lab-min 129)
   * - table access request (``i_ta_req.vld``) to ``o_ta_rsp.vld``
     - ``TBL_BM_QADM``, ``TBL_BM_PADM``, ``TBL_BM_ADM``, ``TBL_BM_STATUS``: **3**.
       ``TBL_BM_CELL``, ``TBL_BM_LINK``: **3** in an idle slot at once; at most **19**
       (``BM_TA_WAIT`` + 3) when the claim
       finds its slot; **22** (cell) or **21** (link read) when it needs the read hold; at
       most **53** when the hold must wait for the gap after an earlier one (`Read hold`_)
   * - hold request (a claiming access that a read keeps from its slot) to ``o_rd_hold``
     - **1**; up to ``BM_HOLD_GAP`` - 1 = 31 more while the gap after the previous hold runs
   * - ``o_rd_hold`` (cycle h) to the claimed slot
     - link read in h+1 (no read request in h+1); cell access or held write in h+2 (the
       queued read of h went in h+1)

Idle-latency budget: "join, cell write and admission 3". For a short frame the descriptor
comes after the frame's words (the lookups take longer than the parser's word path), and the
descriptor-to-enqueue figure, 4, applies; for a long frame the last word comes last, 5 (6 with
a flush): two cycles more than the budget, for the admission stages; the whole path is measured
against its 40 cycles by the top-level run ``idle_latency``. "Descriptor and first cell
read 4": BM's share is ``BM_RD_LAT`` = 3.

Write path, per word: input slice (registered ``o_rdy``), aligner (funnel: a 2-to-1 select and
an NL-to-1 lane select), writer (a word that does not end its cell goes into its collect
register; a cell's last word forms the cell from the collect registers and itself, a 2-to-1
select per word) and bank arbiter (combinational on the slice output and the read request of
the cycle), then the bank RAMs' inputs. The frame record is pushed in the cycle of the last
cell write; the record FIFO shows it the next cycle; the admission is combinational on both
FIFO heads and registers its outputs.

Read path, request in cycle t:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t
     - link RAM read of the cell (always); bank read if the arbiter lets the request go, else
       the request waits in the read queue (one entry, stage 1 of the pipeline)
   * - t+1
     - a queued request reads its bank (it has priority over every other access); data of a
       bank read in t goes into the delay register; a ``free`` request pushes its cell into
       its bank's free list; the link RAM data goes into stage 2
   * - t+2
     - the delay register (read in t) or the bank output (read in t+1) goes into the output
       register
   * - t+3
     - ``o_rd_rsp``, ``o_rd_data``

RAMs
----

Edge-switch figures first, Lab-min in brackets. "Access rate" is per core cycle at most.

.. list-table::
   :header-rows: 1

   * - RAM
     - width x depth
     - ports
     - access rate
   * - packet buffer, 2 banks x 4 RAMs of 128 bits side by side, one cell per address
     - each 128 x 8,192 (128 x 128)
     - one-port (``ita_ram_1p``)
     - per bank one access: a cell read (the RAMs of its word: 4 (1)), a cell write (all four
       RAMs, fewer for a frame's last cell on Lab-min) or a table access (the RAM of its
       quarter)
   * - link RAM (cell -> next cell)
     - 14 x 16,384 (8 x 256)
     - one read, one write (``ita_ram_1r1w``)
     - read: one (cell read request, else table read, else walker); write: one (writer, else
       table write)
   * - free list per bank (2)
     - 13 x 8,192 (7 x 128)
     - one read, one write
     - one push (read free, else walker), one pop (writer)
   * - descriptor FIFO
     - ``$bits(pkt_desc_t)`` x 32
     - one read, one write
     - one push, one pop
   * - frame record FIFO
     - ``$bits(bm_rec_t)`` x 32
     - one read, one write
     - one push, one pop
   * - walk queue
     - ``$bits(bm_walk_t)`` x 16
     - one read, one write
     - one push (join drop or enqueue-stage drop), one pop
   * - reference RAM, 2 (one per bank)
     - (1 + ``ref_w(CFG)`` + 1 + ``fcell_w(CFG)``) x cells per bank: 23 x 8,192 (14 x 128)
     - one read, one write
     - one read-modify-write per cycle (dereference, else final); sweep at init
   * - release queue
     - (``cptr_w(CFG)`` + ``fcell_w(CFG)``) x ``CFG.NCELLS``: 22 x 16,384 (14 x 256)
     - one read, one write
     - one push (release), one pop (walker)
   * - final FIFO
     - ``$bits(bm_fin_t)`` x 8
     - flops
     - one push (enqueue stage), one pop (reference update)
   * - collect registers (Lab-min only)
     - 3 x 128 flops
     - registers
     - one word in per cycle; read with the cell write

The RAM wrappers keep arrays of 4,096 bits and less in flops (the FIFOs on Lab-min, the walk
queue). Each FIFO (``ita_ram_fifo``) keeps two entries in an output buffer and reads its RAM
ahead, so a FIFO that counts entries never shows an empty head (asserted).

Hazards and how they are resolved
---------------------------------

* **Bank conflicts.** One access per bank per cycle. Priority: the queued read; a table
  access that waited 16 cycles; the new read, unless a write held back in the previous cycle
  needs exactly its bank (the write goes, the read is queued); the write; a table access in an
  idle bank. A queued read always goes in the next cycle, so every read keeps its fixed
  latency. A write that is held back wins the next cycle over a new read, but not over a
  queued read: while reads to the write's bank keep the queue occupied (each new read to the
  same bank as the queued one is queued again), the write waits. After ``BM_W_WAIT`` = 16
  cycles in a row it asks for the read hold (`Read hold`_), which leaves the queue empty for
  one cycle, and goes then. Every write is the write of a new cell, so a write is bound to
  one bank only when the other bank has no free cell; with free cells in both banks it is
  held only in a cycle in which the queued read and the new read take both banks (or a
  claiming table access one of them), and it goes in the next cycle.
* **Bank and link port claims under a read in every cycle.** Once the read queue holds a
  read of bank B and the editor reads bank B in every cycle, bank B is taken in every cycle
  (the queued read must go, the new read is queued again to keep the fixed latency), and a
  link RAM read port is taken in every cycle with a read request. No slot can be made
  inside the buffer manager without breaking the fixed read latency: the read hold makes one
  at the editor.
* **Free list head.** A free list shows its head one cycle after a push into an empty list
  (the push goes straight into the output buffer). The writer checks "no free cell" on the
  free counts (both zero: exhaustion) and "free head" per bank (a bank whose count is not zero
  always has a head, asserted in ``ita_ram_fifo``).
* **Freed cell reuse.** A read with ``free`` pushes its cell one cycle after the request, when
  the bank read has been issued (a queued read goes in that same cycle): the cell can be popped
  and written two cycles later at the earliest.
* **Link entries.** A link entry is written when the next cell of the frame is allocated, so
  every link entry of a written frame is in the RAM before its record is pushed; cell reads
  and the walker read only admitted or dropped frames. The link entry of a frame's last cell
  is not written (``cell_rd_rsp_t.next`` is meaningless with ``last``).
* **Descriptor credits.** The parser sends at most ``DESC_CREDITS`` descriptors without a
  credit back; the FIFO asserts that it never overflows.
* **Order.** Frame records and descriptors are both in frame order; the join takes them in
  pairs, and the enqueue stage decides requests in the order it takes them. ``ita_bm_order``
  counts per source port (the descriptor's ``src_port``) the frames handed to the replicator
  whose last copy request the enqueue stage has not taken yet; a unicast frame waits at the
  join while its port's count is not zero (a register: it goes in the cycle after that last
  request at the earliest), and a frame handed over after a unicast frame of its port comes
  after it. So frames from one ingress port to one egress queue leave in arrival order,
  unicast frames and copies alike (a flooded frame and the next one forwarded, a mirrored or
  copied frame and the next one without the flag). Frames of different source ports are not
  kept in order: a unicast frame of another port may go before the replicator's copies.

Read hold
---------

An access that waited its claim time and still finds its slot taken by the cell reads asks
the editor for one cycle without a read: ``o_rd_hold`` (``ita_bm_hold``). The editor's cell
read arbitration grants nothing in the cycle the hold is high, so no read request arrives in
the next one (:doc:`ped`, "Function", read hold).

* **Requests.** A ``TBL_BM_CELL`` access that waited ``BM_TA_WAIT`` = 16 cycles and whose
  bank the queued read takes; a ``TBL_BM_LINK`` read that waited 16 cycles beside a cell read
  request; a cell write held back ``BM_W_WAIT`` = 16 cycles in a row; a walker step (a link
  read or a push) that waited 16 cycles; a final of the reference count that waited 16 cycles
  for a cycle without a dereference. A link write needs no hold: it stalls the writer.
* **Timing.** A request in cycle c raises ``o_rd_hold`` in c+1 (a register). Cycle c+2 has no
  read request (the editor's part): the queued read (a request of c+1) goes; the link RAM read
  port is free: a claiming link table read or the walker's link read takes it; the reference
  RAM has no dereference: a waiting final takes it. Cycle c+3 has an empty read queue and no
  read free (no request in c+2): a claiming cell access or else the held write takes its bank
  before the new read (which is queued, so the read latency stays 3), and the walker's push
  port is free. The outcomes are asserted in ``ita_bm_hold``.
* **Sharing a hold.** One hold serves every waiting requester that needs a different slot.
  Two pairs can need the same one: the link table read and the walker's link read (c+2), the
  cell table access and the held write when they need the same bank (c+3). For each pair a
  turn flag decides: the table access goes first unless it went first at the previous such
  conflict, so the other side waits at most one more hold.
* **Spacing.** From one hold to the next at least ``BM_HOLD_GAP`` = 32 cycles (a gap
  counter; a request waits while it runs). The editor therefore loses at most one read
  cycle in any 32; its rate rule counts that loss (:doc:`ped`, "Rate rule: no underrun").
* **A hold not honoured.** The buffer manager does not depend on the hold for its own
  correctness: a read request in the cycle after a hold is served at the fixed latency like
  any other, the access goes on waiting and raises the hold again once the gap has run.
* **Cost.** One lost read cycle per hold. A hold whose access was served in the meantime
  (the reads paused by themselves) is not taken back. An idle switch raises none.

Wait bounds
-----------

Every wait behind the cell reads has a fixed bound under any read pattern, provided the
editor honours the read hold; each is asserted (a wait counter per requester, checked against
the bound, ``ita_bm_hold``):

.. list-table::
   :header-rows: 1

   * - waiting
     - served at most ... cycles after it started waiting
   * - cell write held back by the bank rule
     - ``BM_CLAIM_MAX`` = 96: 16 (claim time) + 31 (gap of an earlier hold) + 3 (slot) + 32
       + 3 (one more hold when a table access had the slot) = 85
   * - walker step (link read, push)
     - ``BM_CLAIM_MAX`` = 96, per step
   * - final of a reference count
     - ``BM_CLAIM_MAX`` = 96
   * - table access (``TBL_BM_CELL``, ``TBL_BM_LINK``), request to response
     - 22 (cell) or 21 (link read) when the hold is free; at most 53 when it waits for the gap
       after an earlier hold; at most ``BM_CLAIM_MAX`` + 2 when it lost its slot to the other
       side of a pair at the previous conflict

So the join never waits unboundedly behind a stream of cell reads: a walk queue or release
queue entry is freed, and each cell is written, within a bounded time. These bounds are
per step; under an unbroken stream of cell reads of one bank the walker returns one cell per
hold (one in 32 cycles), which is the price of the fixed read latency.

Tables
------

Layouts are packed structs in ``ita_bm_pkg``, bit 0 first. Every access answers with one
response, two cycles after it is served, at most 53 cycles after its request while the editor
honours the read hold (`Read hold`_); an index out of range or a write to a read-only table
answers ``err`` = 1. A new request replaces a pending one.

.. list-table::
   :header-rows: 1

   * - table
     - index
     - access
     - data
   * - ``TBL_BM_CELL``
     - {cell pointer, 128-bit quarter}: bits 1:0 quarter, bits 15:2 (9:2) cell
     - read, write
     - the 128-bit quarter (quarter q = bytes 16q to 16q+15 of the cell). Served in a cycle
       its bank is idle; after 16 cycles it claims the bank (the writer waits, a new read is
       queued); where the queued read holds the bank then, it raises the read hold and takes
       the bank two cycles after it
   * - ``TBL_BM_LINK``
     - cell pointer
     - read, write
     - ``bm_ta_link_t``: bits 13:0 next cell pointer. A read is served in a cycle without a
       cell read request; after 16 cycles it raises the read hold and is served in the cycle
       after it. A write takes a cycle the writer leaves the link write port free, after 16
       cycles it stalls the writer for one cycle
   * - ``TBL_BM_STATUS``
     - 0
     - read
     - ``bm_ta_status_t``: bits 15:0 free cells of bank 0, 31:16 of bank 1, 47:32 frames
       waiting for their descriptor, 63:48 descriptors waiting for their frame, 79:64 dropped
       frames waiting for their cells to be freed (walk queue, release queue and the walker's
       frame), bit 80 init done
   * - ``TBL_BM_QADM`` (0x53)
     - global queue id
     - read, write
     - ``bm_ta_qadm_t``: bits 3:0 ``ALPHA`` (0 off; 1 to 10: alpha = 2^(ALPHA - 7), i.e.
       1/64, 1/32, 1/16, 1/8, 1/4, 1/2, 1, 2, 4, 8; 11 to 15 closed: reserve only), bits
       18:4 ``RESERVE`` (cells). Reset ``ALPHA`` = 7, ``RESERVE`` = 1 (`Enqueue stage and
       admission`_, "Reset state"). Served at once; a write updates ``RESERVE_SUM`` in
       the next cycle and is used by decisions from the second cycle after it
   * - ``TBL_BM_PADM`` (0x54)
     - port, 0 to ``CFG.NPORTS`` (the CPU port last)
     - read, write
     - ``bm_ta_padm_t``: bits 14:0 ``PLIM`` (cells of all the port's queues together), bit 15
       ``PLIM_EN``. Reset 0 (no limit). Served at once
   * - ``TBL_BM_ADM`` (0x55)
     - 0
     - read
     - ``bm_ta_adm_t``: bits 15:0 free cells (both banks), 31:16 ``RESERVE_SUM`` (saturates
       at 65,535), 47:32 shared free cells ``S``, 63:48 live multicast frames, 79:64
       release-queue entries, 95:80 finals waiting in the final FIFO. Served at once

Writes to cells and link entries while traffic runs change the buffer under the datapath; they
are meant for bring-up and tests on an idle switch.

Init sweep
----------

After reset each free list is filled with every cell index of its bank, one per cycle, both
banks in parallel; ``o_init_done`` rises one cycle after. The packet buffer and the link RAM are
not cleared: the datapath writes a cell and its link entry before it reads them. A table read
of a cell or link entry never written returns whatever the RAM holds.

Assertions
----------

Fixed read latency; one access per bank per cycle; the write only on a bank with a free cell;
the bank rule (a write takes the bank of a new read only when it was held back in the previous
cycle and no other bank with a free cell is left to it; a write is held back only when every
bank with a free cell is taken); every bank access takes at least one of its RAMs, a cell write
the first; a held read is queued; descriptor FIFO never overflows; no descriptor, cell read or
enqueue before the init sweep; free counts within the bank size; FIFO push into a full FIFO, pop
of an empty head, count against the entries held; the aligner's framing (no word outside a
frame, no start inside a frame, start lane in range, frame length between 60 bytes and the
configuration's largest frame); the writer's grants; the collected cell written once (Lab-min,
simulation only: no word position collected twice, a cell write finds every earlier word of its
cell collected, a cell written before its word 3 only as a frame's last cell); a cell's last word
taken only with its write or discarded; the join (source port, length); a drop descriptor
carries a reason; the enqueue stage's round robin grants one request per cycle and only a
waiting one; the order per source port (``ita_bm_order``: a count never wraps or goes below
zero, no unicast frame taken while its port's count is not zero); the reference count
(`Multicast references`_); the release queue bound (never pushed full; live multicast
frames plus queued releases within ``CFG.NCELLS``; an entry fits its widths); the wait
bounds (`Wait bounds`_); destination in range; an enqueue has cells and a free descriptor;
the dynamic threshold at most 8 x the buffer's cells;
one link writer and one push source per bank per cycle; the editor's event held
while busy; the table-access response two cycles after service; the outcome of a read hold that
the editor honoured (no read request in the cycle after it): a claiming link read served in that
cycle, a claiming cell access in the cycle after, a claiming held write in the cycle after
unless a table access takes a bank then (``ita_bm_hold``). That the editor honours the hold is
asserted in the editor (:doc:`ped`, ``a_hold_no_read``), not here: a read that comes anyway is
served at its fixed latency, and the claim waits as it would without the hold, which a bench
that plays the editor without the hold sees. Simulation only (under ``ifndef SYNTHESIS`` because
synthesis has no use for them): a shadow allocated bit per cell (no cell allocated twice, no
cell freed twice, no read of a free cell); a count of the cycles since the last hold, apart from
the gap counter (holds at least ``BM_HOLD_GAP`` cycles apart); a shadow of the frames in the
replicator with a sequence number per source port (copy requests of the shadow's head frame;
no unicast frame taken with an earlier frame of its port in the shadow; each port's requests
taken in arrival order).

Known limitations
-----------------

* Under an unbroken stream of cell reads of one bank (possible on Lab-min, whose egress can
  exceed its core bandwidth) the walker returns one cell per read hold, one in 32 cycles; the
  wait of each step is bounded (`Wait bounds`_), the throughput is not that of an idle link
  RAM.
* A table access, a claim of which needs the read hold within 31 cycles of an earlier hold,
  waits for the gap: up to 53 cycles from request to response instead of 22.
* The cell write rate is one cell per cycle. Frames just over a multiple of 64 bytes need
  almost twice the cells per byte; at line rate on every port such a mix exceeds one cell
  write per cycle, and the input back-pressures the ingress. This is the specification's
  buffer bandwidth.
* The admission decision uses the free-cell count of two cycles before and QM's counts of
  the dequeues up to the cycle before; cells written in those cycles by frames still being
  written are not in it (write first, admit at the end).
* A cell write held back by the reads (every bank with a free cell taken in the cycle of a
  cell's last word: the queued and the new read, or the one bank left with free cells) holds
  the input for that cycle. With free cells in both banks a read is queued only behind a
  claiming table access or a held write, so under traffic this is rare; with one bank full
  and a stream of reads to the other it is the wait bound of `Wait bounds`_.
* The number of live multicast frames is bounded only by the buffer: a port that holds many
  copies (paused, or slow, such as the CPU port) keeps their frames' cells until admission
  (per-queue thresholds, `Enqueue stage and admission`_) or exhaustion drops what follows.
  With the thresholds at their reset state (alpha 1) one such queue holds at most about half
  of the shared pool; several congested queues of one port together hold more (``k/(k+1)``
  of it), which only a port limit bounds. With the thresholds off such a port can take the
  whole buffer.
* The Lab-min packet buffer is eight RAMs of 128 bits x 128 (four per bank, one cell per
  address). The RAM map of :doc:`integration` ("RAMs") builds each of them from one
  256 x 256 one-port macro, a quarter of whose bits are used: eight macros for the 16 KiB
  buffer. Two RAMs of 256 bits per bank would halve that, at the cost of a read-modify-write
  for a table write of one quarter; not done in this revision.
* No table access reads the reference RAM.
* A unicast frame behind a frame of its own source port in the replicator waits at the join,
  and the frames of every port behind it wait too: with the replicator otherwise idle, n + 2
  cycles after a frame of n candidates (the replicator's pipeline and the take of the last
  request). Traffic that mixes unicast frames and frames with copies on one port therefore
  joins more slowly than the enqueue stage's one request per cycle; the line-rate target
  (unicast only) and the multicast target (one port, copies only) have no such mix.

Verification status
-------------------

The order per source port between unicast frames and copies (``ita_bm_order``, this
revision):

* ``make lint``: clean; ``make elab``, Lab-min only: clean. ``make test TB=bmqm``: Lab-min 15
  of 16 runs passed, ``reserve`` failed as listed in the known issues (same message as
  before this revision); Edge-switch 16 of 16 passed. ``make test TB=top CFG=lab``: 28 of 28 passed. Edge-switch, each run by its
  make target: ``line_rate`` (20,000 frames, 0 drops, 33,688 core cycles), ``line_rate_25g``
  (0 drops, 42,317 cycles), ``mc_target`` (0 ingress drops, 0 copies lost, 16,000 copies
  delivered, 2,000 frames in 110,400 cycles), ``mc_random``, ``mc_random_s2``,
  ``mc_random_mircpu``, ``trace_copies``, ``cap_join``: passed.
* With the join's hold removed in a copy of the RTL (not in the project), ``bmqm`` Lab-min
  ``mcast`` stops on ``a_uni_after_copies`` (a unicast frame of port 2 taken before the copies
  of an earlier frame of its port): the bench's traffic reaches the case, and the shadow
  assertion sees it.
* Not run: the other Edge-switch top-level runs; coverage; formal proofs. No test of the
  project's own sends the case of a unicast frame right behind a flooded frame of its port to
  one queue and checks the order at the egress port.

Whole-cell writes (both configurations one cell per bank address, Lab-min cells collected
and written in one access) and the release queue of ``CFG.NCELLS`` entries (earlier
revision):

* ``make lint`` (Verilator ``-Wall`` and slang on both tops, Verible's format check of every
  file): clean. ``make elab``: clean on both configurations.
* Top level, Lab-min, each run by its make target (one result file each): ``incast``,
  ``random_unicast``, ``buffer_exhaust``, ``mc_random``, ``counters``, ``trace``: passed.
  ``incast`` (seed 79): the parser input held back in 0 of the window's 60,801 cycles (11,526
  with the per-word writes of the earlier revision), no frame to ports 1 to 3 lost, port 0
  never idle with data queued.
* Top level, Edge-switch: ``incast``, ``mc_target``, ``mc_random``, ``line_rate``: passed.
  ``route_change`` (seed 47) fails, with frames lost to ``DROP_BUF_EXHAUSTED``; located with
  counters added to a copy of the bench (not in the project): the join never waits on the
  release queue, live multicast frames grow past the earlier release reserve of 1,024 (940 at
  core cycle 138,299, 1,278 at 148,299) to 2,267 at 179,555, when the buffer has no free cell
  left. The cells are queued for ports 2, 3 and 4 (3,345, 3,894 and 4,512 cells) and the CPU
  port (7,932; a multicast frame's cells count in each queue of its copies), whose transmitters
  run without a gap (ports 2 to 4: 6,250 beats in every 6,250 transmit cycles) or at the
  CPU-port consumer's rate (about 2,200 beats in 3,200 cycles, the bench's 70 % ready) while
  their queues grow: the run offers these ports more than they carry for longer than the buffer
  holds. Admission thresholds are off in the run (reset state), and the model does not time the
  exhaustion drops: the 9,298 frames the scoreboard finds lost are the 9,298
  ``DROP_BUF_EXHAUSTED`` drops the switch counted, and at quiescence all 16,384 cells are free
  with no frame waiting for the walker. Before this revision the same load filled the release
  reserve instead and the ingress overflowed.
* ``make test TB=bmqm``, both configurations, with the bench reworked for this organization
  (its bank probe, the runs ``rate`` and ``reserve``; test plan, buffer-manager chapter): 32
  of 32 runs passed. ``rate``: 2,000 words taken in 2,000 cycles with cell reads of the same
  bank in 55.7 % and 70.8 % of the cycles (Lab-min), 53.6 % and 69.3 % (Edge-switch), no word
  waiting. ``reserve``: 128 (Lab-min) and 8,192 (Edge-switch) live multicast frames, more than
  the earlier release reserve, every one handed to the replicator and the 200 unicast frames
  behind them decided without the join waiting.
* Not run: coverage; formal proofs; the other top-level runs (``make test``).

Multicast references, the enqueue stage with admission, the wait bounds (earlier revision), run
while the RTL was written:

* Lint: ``verilator --lint-only -Wall`` on ``ita_esw_lab`` and ``ita_esw_edge`` and on
  ``ita_bm``, ``ita_qm``, ``ita_mcr`` alone; ``slang`` on both tops; Verible's format check of
  this unit's files: clean. ``make elab``: see the report of this revision.
* ``make test TB=top CFG=lab``: the eight bridged runs (``model_parse``, ``random_unicast``,
  ``reset_traffic``, ``buffer_exhaust``, ``idle_latency``, ``table_writes``, ``interrupts``,
  ``reset_domains``) passed; ``random_unicast`` floods unknown unicast and mirrors, so it runs
  the replicator, the reference counts and the release through the walker. With the run list
  registered later (16 runs): ``driver``, ``routed``, ``edits``,
  ``learning``, ``counters``, ``shaper`` passed as well; ``route_change`` failed one check of
  the bench (its untimed drops, 978 ``DROP_ING_OVERFLOW`` and 4,169 ``DROP_BUF_EXHAUSTED``,
  against 4,169 frames it counted lost), with all 256 cells free at quiescence;
  ``mc_random`` stopped on the queue manager's cell-count assertion, since changed (a queue
  may hold more cells than the buffer when two copies of a frame are in it, queue manager
  chapter).
* ``mc_random`` after that change, Lab-min, started by hand: seed 43 with 1,500 frames passed
  (every counter equal to the model's, all cells free at quiescence); seed 53 with 1,500
  frames (the registered run) failed in the bench's scoreboard on frames with two copies in
  one queue (a replication-list entry for the CPU port and the copy to the CPU port, both
  queue 0): the switch sends them in the replicator chapter's order (list entry first), the
  scoreboard expected the CPU copy first; every counter equal to the model's, all cells free
  at quiescence. An earlier revision (before the unicast copy's trap reason was set apart
  from ``TRAP_COPY``) passed seed 41 with 800 frames.
* Edge-switch: the top-level runs with traffic stop on assertions of the editor's read
  contexts (``ita_ped_rdctx``: ``a_last_read_count``, ``a_last_cell_count``,
  ``a_tail_no_read``), and every run on an assertion of the prefix engine's level RAM at
  reset; ``buffer_exhaust`` met its own checks apart from the latter. The Edge figures of
  line rate and of the multicast target are therefore not measured by a passing run in this
  revision.
* Not run: a unit bench of the references, the enqueue stage or the wait bounds (none exists;
  the bound assertions ran in the top-level runs above only, where the read hold comes from
  held writes and table accesses); coverage; formal proofs.

The read hold (earlier revision):

* Lint: ``verilator --lint-only -Wall`` and ``slang`` on both tops, and Verilator on
  ``ita_bm`` alone: clean; ``verible-verilog-format --verify`` on this unit's files: clean.
* ``make test TB="bmqm ped top"``, both configurations: the BM/QM testbench does not connect
  ``o_rd_hold`` and does not honour the hold yet (a change is requested of its owner); its
  runs pass except ``claim``, which still fails (table read B waits until the bench stops its
  stream of reads). The top-level runs pass except ``interrupts`` on Edge-switch, which
  fails the same way with the RTL before this change (buffer exhaustion interrupt not seen;
  no hold is raised in that run). In the top-level runs the hold comes only on Lab-min, from
  held writes (in a copy with a debug counter: 10 holds in ``random_unicast``, 9 in
  ``reset_traffic``), and the outcome assertions hold.
* In a copy of the BM/QM testbench changed as requested (the dispatcher model leaves out its
  read in the cycle after a hold; not in the repository, not a make target), both
  configurations: ``claim`` answered table read A in 19 cycles and table read B in 22 in all
  four rounds (the figures of `Pipeline and latency`_); ``bank`` raised 52 write holds on each
  configuration and passed; every other run passed except ``random`` on Edge-switch, which
  missed one of its stimulus goals (a same-cycle enqueue and dequeue on an empty and a
  one-packet queue) with the changed read timing: the bench's owner has to look at its seed
  or length.
* ``make elab`` (Yosys structural check of the whole design): clean on both
  configurations.
* Not run: coverage measurement; formal proofs of the hold; the debug bench of
  the earlier revisions (below).

Earlier revisions (before the read hold; not repeated since):

Run with a debug bench outside the project (BM and QM together; a core-bus
packer model, a resolver model with descriptor credits, a scheduler model and an editor model
that checks every byte it reads; random initial state, assertions on):

* Lint: ``verilator --lint-only -Wall`` and ``slang`` on ``ita_bm`` in both configurations:
  clean. Yosys ``read_slang --ignore-assertions``, ``hierarchy``, ``proc``, latch check,
  ``flatten``, ``check -assert``: clean in both configurations. ``read_slang`` rejects the
  concurrent assertions (of this unit and of the common cells alike), hence
  ``--ignore-assertions``.
* Random runs, 1,000 to 3,000 frames each, on both configurations: 60-byte to largest frames,
  every start lane, shared words, error marks (both kinds), drop descriptors, slow and fast
  editor and scheduler, buffer exhaustion, table accesses during traffic, editor drop events
  through the merge. Checked: each frame enqueued or dropped in frame order with the expected
  reason and byte count, per-queue order, every byte read back, every cell and descriptor back
  in the free lists at the end. Lab-min runs reach the queued read and the held write many
  thousand times; Edge-switch runs reach them only under buffer exhaustion (a new cell there
  can nearly always go to the other bank).
* ``DROP_NO_DESCRIPTOR``: run on Lab-min with the descriptor pool cut to 16 in the bench (not a
  shipped configuration; in both shipped ones the cells run out first).
* Throughput, Edge-switch, 60- to 64-byte frames back to back with valid held high: the 3,271
  words of 3,000 frames taken in 3,271 cycles, with every frame dropped (error mark, or drop
  descriptor) and with every frame forwarded and read back.
* Latency, Edge-switch: descriptor to enqueue 2 cycles, last word to enqueue 3 (4 with a flush
  cycle), printed per frame by the bench.

The project's BM/QM testbench (``make test TB=bmqm`` and ``TB=bmqm_pd``, written by another
engineer from this chapter; its runs are described in the test plan's buffer-manager chapter)
covers reset in the middle of traffic and the bank rules; the top-level tests run the unit in
the whole switch. Not run: coverage measurement, formal proofs of this unit.

This revision (the unit split by function into ``ita_bm``, ``ita_bm_store`` and
``ita_bm_release``; the table-access front end and the trace-tap registers as common cells):
``make test TB=bmqm`` in both configurations, 32 of 32 runs pass; Verilator ``-Wall`` and
slang on both tops: clean.
