Test plan: buffer manager, multicast replicator, queue manager and dispatcher
=============================================================================

This chapter is the test plan of two unit testbenches: the buffer manager, the multicast
replicator and the queue manager together (``dv/tb/bmqm``, top ``ita_tb_bmqm``, make targets
``make test TB=bmqm`` and ``make test TB=bmqm_pd``) and the packet editor and dispatcher alone
(``dv/tb/ped``, top ``ita_tb_ped``, ``make test TB=ped``). Runs, plusargs and configurations are
registered in each folder's ``tb.mk``.

Both benches are class based (one class or test per file) and check against models written from
the chapters "Buffer manager (BM)", "Multicast replicator (MCR)", "Queue manager (QM)", "Packet
editor and dispatcher (PED)", "Interfaces between units" and "Integration" and from the comments
of the shared package, never from the RTL. Every run starts from random initial state
(``+verilator+rand+reset+2``, built with ``--x-assign unique --x-initial unique``) with the
RTL's assertions on. Outside resets the benches drive the don't-care fields of the inputs with
random values. A run passes only when the binary exits 0, prints ``TEST PASSED`` and prints no
error line. Each bench has a cycle watchdog (``+max_cycles``) and a progress watchdog that fail
the run.

Neither bench has covergroups. The coverage goals are counters that each test checks at the
end of its run (``require``): a goal that is met prints ``COVERED ...``; one that is not met
is an error (``not reached: ...``) and fails the run. The goals of each run are listed in
the run tables below.

Buffer manager and queue manager (``dv/tb/bmqm``)
-------------------------------------------------

``ita_bm``, ``ita_mcr`` and ``ita_qm`` are connected as at the top level: BM's enqueue drives
QM's enqueue input, QM's free-descriptor count and its occupancy per queue and per port drive
BM's admission, BM's join hands multicast frames to the replicator, the replicator's copy
requests go to BM's enqueue stage and BM's results come back to it; the three units share one
reset and one table-access bus, and QM's timestamp input is the core cycle count. The bench
drives every input on the falling edge of the clock and samples the outputs there, among them
the signals between BM and the replicator (``o_mc_frm`` / ``i_mc_frm_rdy``, the copy
requests and ``o_mc_res``), which it observes but does not drive.

.. list-table::
   :header-rows: 1

   * - target
     - configurations
     - runs
   * - ``make test TB=bmqm``
     - Edge-switch and Lab-min
     - ``smoke``, ``random``, ``sameq``, ``exhaust``, ``errors``, ``reset``, ``bank``,
       ``claim``, ``mcast``, ``adm``, ``bound``, ``errors_mc``, ``exhaust_mc``, ``reset_mc``,
       ``rate``, ``reserve``
   * - ``make test TB=bmqm_pd``
     - Lab-min with a pool of 16 packet descriptors (the build define ``ITA_TB_NPDS=16``
       sets ``NPDS`` for both units); not a shipped configuration
     - ``exhaust``, ``random``, ``mcast``

``bmqm_pd`` exists to reach ``DROP_NO_DESCRIPTOR``. In both shipped configurations every
enqueued frame holds at least one cell and there are as many descriptors as cells, so the
cells always run out first.

What the bench plays
~~~~~~~~~~~~~~~~~~~~

* **Parser (core bus).** The driver packs frames into core words the way the aggregator's
  packer does. A frame in a new word starts on lane 0 a quarter of the time, otherwise on a
  random lane. A frame may instead share the word that ends the previous frame (60 % by
  default), starting at its next free lane or, one time in four, at a later lane. The last word
  carries the end byte and the error marks. The driver puts random idle cycles between words
  (10 % by default) and holds each word until BM takes it. It counts shared words, frames that
  need the flush cycle, start lanes and the cycles a word waited for ``o_rdy``. Frames are
  60 bytes to the configuration's largest frame: 35 % 60-128 bytes, 20 % within one byte of
  a multiple of 64 (up to 24 cells), the rest 129-1,518 bytes or, for the share of long frames
  (15 % by default), 1,519 bytes to the largest. The source is any port, the CPU port
  included. For a pipeline-inject frame the descriptor carries the port named by the inject
  header, as the join expects.
* **Resolver.** One descriptor per frame, in frame order, at most one per cycle, issued by
  default 0 cycles (20 %), 1-40 cycles (65 %) or 41-300 cycles (15 %) after the frame was
  placed on the bus (``random`` changes the mix per phase), so a descriptor may come before
  the frame's first word or long after its last. The
  fields are random except the action and destination (forward to a queue, 40 % to one of
  three hot queues), ``copy_cpu`` and ``mirror`` (0), and the length. The length is the frame's,
  except for a quarter of the frames with an error mark, which get a random length. A share of
  the frames (10 % by default) get ``ACT_DROP`` with one of twelve reasons: the nine of the
  action resolver chapter's precedence (``DROP_MALFORMED``, ``DROP_INJECT_HEADER``,
  ``DROP_UNKNOWN_VLAN``, ``DROP_VLAN_FILTER``, ``DROP_SRC_DISCARD``, ``DROP_ROUTING``,
  ``DROP_DISCARD_ENTRY``, ``DROP_SAME_PORT``, ``DROP_REPLICATION``), ``DROP_NO_ROUTE``, which
  that chapter names for the prefix engine, and ``DROP_TTL_EXPIRED`` and ``DROP_EMPTY_GROUP``,
  which the shared package reserves for lookups not built yet. The
  resolver holds ``DESC_CREDITS`` (32) credits: it takes one per descriptor, waits when it has
  none, and counts a credit returned that was never taken as an error.
* **Scheduler.** At most one dequeue per cycle, only for a queue with a packet not yet
  requested. The scheduler keeps its own count per queue from the enqueues it sees, and an
  enqueue counts in its own cycle, so a queue can be dequeued in the cycle of its enqueue. It
  allows a limited number of frames per port at the dispatcher (2 by default). Modes: random
  dequeues, a dequeue of the queue enqueued in this cycle (random, or forced for one queue),
  a dequeue of one queue in every cycle it holds a packet, locks per queue, stop.
* **Dispatcher.** A read context per port walks each dequeued frame's cells: one read per
  core word, at most one read per cycle in round robin over the ports, with random idle
  cycles (10 % by default) and random one-cycle pauses per context. ``free`` is set on the
  last read of each cell, and ``last`` on the frame's final read only (the shared package:
  "final read of the frame"). The next cell of a frame comes from ``o_rd_rsp.next`` of a read
  of the cell before (not meaningful for a read of the frame's last cell). It honours BM's
  read hold as the editor does (chapter "Packet editor and dispatcher (PED)", Function, read
  hold): in the cycle after a cycle with ``o_rd_hold`` high it issues no read, neither a
  regular nor a repeated one, and the read that was due waits (the round robin does not
  move). It checks that every hold is a one-cycle pulse, known (not X), and at least 32
  cycles after the previous one (chapter "Buffer manager (BM)", Read hold, Spacing), and the
  bench top asserts that no read request comes in the cycle after a hold
  (``a_hold_no_read``). The summary prints the holds, the least gap between two and the
  cycles in which a hold held a read back.
* **Editor drop events.** A ``DROP_TX_DISABLED`` event on ``i_evt_drop_ped`` now and then
  (3 % of cycles by default), held while ``o_evt_drop_ped_busy`` is high.
* **Table-access master.** One access at a time: a one-cycle request with a new tag, then
  exactly one response, from the unit that owns the table.

Where the expected values come from
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard (``ita_bmqm_sb``) is written from the chapters "Buffer manager (BM)" (Function,
Interfaces, Pipeline and latency, Tables, Init sweep) and "Queue manager (QM)".

* **Join.** Every ``o_res_credit`` pulse is one join, in frame order, one cycle after it. It
  must not come before the frame's descriptor or its last word. A join drop is a BM drop event
  (``o_evt_drop_core`` in a cycle with ``o_evt_drop_ped_busy`` high) in the credit's cycle; a
  multicast kind (``ACT_GROUP``, or ``ACT_FORWARD`` with ``mirror`` or ``copy_cpu``) must
  have been taken on ``o_mc_frm`` in the join cycle, with the frame's cell count, counted
  length and the descriptor as joined; any other frame becomes a unicast request whose outcome
  (``o_enq`` with ``mcast`` = 0, or a drop event with ``DROP_ADMISSION`` or
  ``DROP_NO_DESCRIPTOR``) comes 3 cycles after the join (chapter "Buffer manager (BM)",
  Enqueue stage and admission, Pipeline), in join order. The expected outcome follows the
  chapter's order of precedence:

  1. an error mark: ``DROP_OVERSIZE`` for truncation, ``DROP_MAC_ERROR`` otherwise;
  2. ``ACT_DROP``: the descriptor's reason;
  3. buffer exhausted: ``DROP_BUF_EXHAUSTED``, where the test predicts it (see ``exhaust``),
     or either outcome where the test allows both. The scoreboard counts a frame as
     exhausted in the middle when ``TBL_BM_STATUS`` showed fewer free cells than it needs
     (and at least one) just before it, showed no free cell while its record waited for its
     held descriptor, and the frame was dropped (with whichever reason of this list);
  4. (enqueue stage) admission: ``DROP_ADMISSION`` where the test's model of the chapter's
     decision predicts it (run ``adm``; every other run keeps the reset configuration, in
     which every frame is admitted while descriptors last);
  5. (enqueue stage) no descriptor: ``DROP_NO_DESCRIPTOR`` is accepted only when QM's free
     count, less the enqueue of its cycle, was zero in one of the three cycles before the
     outcome, and an enqueue only when it was not zero in one of them (the chapter fixes the
     correction of the count, not the cycle in which the stage samples it; the bench does not
     tie the check to one cycle);
  6. otherwise the frame is enqueued.

  A drop event carries the reason and the counted length. ``o_evt_qdrop`` comes exactly with
  ``DROP_BUF_EXHAUSTED`` join drops of frames of action ``ACT_FORWARD`` without an error mark
  and with every enqueue-stage drop of a unicast frame (``idx`` = global queue id, ``bytes`` =
  length); an exhausted ``ACT_GROUP`` frame has none. ``o_irq_exhausted`` pulses exactly with
  ``DROP_BUF_EXHAUSTED`` join drops, ``o_irq_no_pd`` exactly with the ``DROP_NO_DESCRIPTOR``
  decisions of unicast frames and copies. None of these outputs may appear without its
  drop.
* **Replicator (chapter "Multicast replicator (MCR)", Candidates and copy order, Admission
  per copy and counting).** For each frame taken on ``o_mc_frm`` the model builds the copy
  list: for ``ACT_GROUP`` the list entries ``rep_base`` .. ``rep_base + rep_len - 1`` (address
  wrapping at ``REP_ENTRIES``) of the model's copy of ``TBL_MCR_LIST`` (zero after each reset,
  then what the test wrote), less the entries of the ingress port when ``excl_src`` is set and
  the entries of a port above ``NPORTS``; for ``ACT_FORWARD`` the unicast copy; then the mirror
  copy and the copy to the CPU port. Each copy's ``qm_pkt_t`` is built by the chapter's table
  (port and queue, rewrite with the outer-tag operation of the shared rule written again in
  the bench, on the tag VID: 0 for a frame with ``prio_tag``, else the ingress VID; VID,
  routed and next hop from the entry, ``trap_hdr`` for the CPU port, the trap
  reason, ``mcast`` = 1, the frame's head cell, cells and length). The copies are checked in
  copy order at BM's results (``o_mc_res``, which must come 3 cycles after each request taken,
  one per request, a ``none`` request answered without ``enq`` and with ``drop`` only for
  ``empty``): an ``enq`` result must come with the copy on ``o_enq`` and every field equal to
  the model's (``ts_enq`` aside); a dropped copy's result carries the queue and the length;
  one cycle later the replicator's events must be exactly ``mc_copy`` (queue id, length) for
  an enqueued copy, ``mc_qdrop`` and ``mc_drop`` (reason) for a dropped one, one ``mc_drop``
  with ``DROP_EMPTY_GROUP`` for a frame without a copy request, with ``IRQ_MCR_DROP`` exactly
  with ``mc_drop``. BM's own drop events never count a copy. Copies join the model's queues
  like unicast frames, so dequeue order per queue (frame order) and the whole ``qm_pkt_t`` at
  dequeue are checked as for unicast frames.
* **Enqueue** (unicast). Destination, cell count, counted length, ``mcast`` = 0, and the
  descriptor's rewrite, presence, offsets, source port, trap and drop reasons, trace fields
  and ingress timestamp. The head cell must be in range. The model keeps the enqueued frames
  per queue.
* **Queue manager.** ``o_evt_enq`` one cycle after each enqueue, with the queue id and the
  length. Every dequeue response comes exactly ``QM_DEQ_LAT`` (2) cycles after its request,
  with the request's port and queue and the queue's oldest frame: the whole ``qm_pkt_t`` of its
  enqueue, with ``ts_enq`` = the cycle of the enqueue. Through the bypass of an empty queue,
  the response carries the frame enqueued in the cycle of the request. ``o_evt_deq`` comes with
  every response. Every cycle, ``o_q_pkts`` of every queue equals the scheduler's count.
  ``o_pd_free`` equals a descriptor model: an enqueue that does not bypass takes one, a
  dequeue that does not bypass returns one a cycle after its request, and each change shows
  one cycle later.
* **Fixed figures.** The bench types in the chapters' figures (cell read latency 3, dequeue
  latency 2, descriptor to enqueue 4, last word to enqueue 5 and 6 with a flush cycle, join to
  the enqueue-stage outcome 3, copy request to its result 3, table-access claim after 16
  cycles, wait bound 96, replicator sweep ``REP_ENTRIES`` + 1); it does not take them from the
  units' packages.
* **Cell reads.** Every response comes exactly ``BM_RD_LAT`` (3) cycles after its read, with
  the read's port and ``last``. The words are put back together and compared with the sent
  frame byte for byte. Each next-cell pointer must be in range, the same from every word of a
  cell, and equal to the ``TBL_BM_LINK`` entry where one was read. A frame's chain has exactly
  its number of cells. A cell found in two frames that are both still live is an error (a
  multicast frame's cells are live from its hand-over until the model releases it: every copy
  decided and every enqueued copy read). The dispatcher model never sets ``free`` on a copy
  and sets ``deref`` with the frame's head cell on each copy's final read; unicast reads carry
  ``deref`` = 0.
* **Event merge.** In a cycle without a BM drop, ``o_evt_drop_core`` equals the editor's event
  when there is one, and is not valid when there is none. A BM drop is shown instead, with
  busy high, and the editor holds its event.
* **Table access.** A unit's response bus is all zero between responses. Only the owner
  answers (BM, QM or the replicator), with the request's tag and never twice. An access to
  another unit's table (``TBL_EM_CAM``) gets no answer within 100 cycles. An access with no
  answer within 20,000 cycles is an error. The reads made beside the traffic are compared
  with the model:

  * ``TBL_QM_QUEUE`` of a queue that the test locks against dequeues: packets and cells of
    the frames enqueued before the access was served;
  * ``TBL_QM_PD`` of its head, second and tail descriptors: first cell, cells, length,
    multicast 0, ingress port, both timestamps, reserved bits 0, the head's next pointer;
  * ``TBL_BM_CELL``: a random quarter of the head cell against the frame's bytes;
  * ``TBL_BM_LINK`` of the head cell, and a quarter of the second cell;
  * ``TBL_BM_STATUS``: init done, free counts within a bank, reserved bits 0.

  These must answer ``err`` = 1: an index out of range on each of the five tables, writes to
  ``TBL_QM_QUEUE``, ``TBL_QM_PD`` and ``TBL_BM_STATUS``, and ``TBL_BM_STATUS`` index 1.
  Each read is also counted as a read under traffic when frames were in flight (placed and
  not yet read back) in the cycle its request went out; the goals "table reads while frames
  are in flight" count only those.
* **Reset and init sweep.** After the first reset and after every later one, the sweep times
  are compared with the chapters: reset release to BM's ``o_init_done`` is cells per bank + 1
  (Edge-switch 8,193, Lab-min 129) and to QM's is NPDS + 1 (16,385, 257, and 17 in
  ``bmqm_pd``); reset release to the replicator's ``o_init_done`` is ``REP_ENTRIES`` + 1
  (4,097, 33): printed in every run, an error only in runs with ``+check_mcr_init``
  (``smoke``), so that one known mismatch fails one run per configuration rather than all.
  From the second cycle of a reset until the three sweeps end, no output may pulse (enqueue,
  credit, dequeue response, read response, copy requests and results, events, busy,
  interrupts, table responses, the dequeue hold), and the bench offers nothing to the
  units.
* **Scheduler model and QM's dequeue hold.** No dequeue request in the cycle after
  ``o_deq_hold`` (chapter "Queue manager (QM)", Dequeue hold).
* **Flow control.** Runs that must not exhaust the buffer place a frame only if an upper
  bound of the cells in use, plus the frame's cells, fits in the buffer. A cell leaves the
  bound when its freeing read has been answered. A dropped frame's cells leave it when a
  ``TBL_BM_STATUS`` read issued after the drop shows no frame waiting for the walker. A
  multicast frame's cells leave it once the model has released the frame (every copy decided
  and every enqueued copy read back), a ``TBL_BM_ADM`` read issued after that showed no final
  waiting, and a ``TBL_BM_STATUS`` read issued at least 8 cycles after that one shows no frame
  waiting for the walker: a frame's final may take its update slot, and so release the
  frame, after the last copy's read (chapter "Buffer manager (BM)", Multicast references,
  Pipeline), and a status read between the two would show nothing waiting.
* **Leak check additions.** ``TBL_BM_ADM``: free cells = ``NCELLS``, no live multicast frame,
  no release-queue entry, no final waiting; ``TBL_MCR_STATUS``: no frame in the frame FIFO or
  the pipeline, init done; ``o_buf_used`` = 0; no copy of the model undecided and no
  multicast frame unreleased.

Probe of internal signals
~~~~~~~~~~~~~~~~~~~~~~~~~

``ita_tb_bmqm_probe`` checks the bank rule and the bank organization of the chapter "Buffer
manager (BM)" (Function, RAMs, "Hazards and how they are resolved") every cycle. The
organization it checks is the chapter's: in both configurations a bank is four one-port RAMs
of 128 bits side by side with one cell per address (RAM q holds bytes 16q to 16q+15 of every
cell); a core word of a cell is the RAMs of its bytes (Edge-switch: all four; Lab-min: RAM w
for word w); every cell write is the write of a whole new cell in one access. It reads these
signals inside ``ita_bm``:

* ``bk_ce``, ``bk_we``, ``bk_addr`` and ``bk_sub``: the bank RAM ports (enable, write, cell
  index, the RAMs of the bank that take part);
* ``w_req``: the writer's request for a cell write;
* ``t_go`` and ``t_bank``: the table-access grant and its bank;
* ``fl_count``: the free count of each bank.

It also reads the cell read request and the table-access bus. It checks:

* a new read goes at once, at its cell and on the RAMs of its word, or is queued and goes in
  the next cycle with the same cell and RAMs, and no bank is read without a read request;
* a cell write is one access on the RAMs of the cell's first words from RAM 0 (all four but
  for a frame's last cell that ends before its last word, on Lab-min), on a bank with a free
  cell;
* a cell write never takes the bank of a queued read, nor the bank of a new read of the same
  cycle, except for a write held back in the previous cycle that may use no other bank; that
  new read is then queued;
* at most one cell write per cycle, and only with a write request;
* a cell write in a cycle without a read or a table access goes to the bank that had more
  free cells in the previous cycle (when it may use that bank);
* a write is held back only when every bank it may use is taken, and a write held in the
  previous cycle yields only to the queued read or a table access;
* a new read is held back only behind a queued read, a table access or a held write;
* a table access uses one RAM of its bank;
* a table access takes a bank from a write or a new read only after 16 cycles since its
  ``TBL_BM_CELL`` request (the chapter's figure, a parameter of the probe).

The probe does not read the buffer's contents: they are checked at the units' ports (every
frame read back byte for byte) and through ``TBL_BM_CELL``, whose index stays {cell, quarter}
whatever the RAM organization, against the frames as the bench sent them.

Violations are errors. The probe also counts the cases it saw, and the ``bank`` run's goals
use those counts. Renaming these signals inside ``ita_bm`` breaks the bench's build.

Runs
~~~~

The plusargs are ``+test``, ``+seed`` and ``+frames``. The same arguments run on every
configuration of the target, except the frame count of ``random`` (below). Every run ends in
the same way:

* drain: every placed frame admitted, dequeued and read back;
* leak check: ``TBL_BM_STATUS`` read once the walker is done, every cell back in its bank
  (NCELLS / 2 free in each), no frame, descriptor or dropped frame pending, init done;
  ``o_pd_free`` = NPDS; all 32 descriptor credits back at the resolver; ``TBL_QM_QUEUE`` of
  every queue with zero packets and cells, and ``o_q_pkts`` zero; no live cell in the model;
* latency lines: the cell read latency, the dequeue latency, the bypass latency (enqueue to
  dequeue response, 0 + ``QM_DEQ_LAT``) and the descriptor-to-enqueue latency (frames written
  at least 64 cycles before their descriptor, the frame before joined before the descriptor,
  no copy request of the replicator and no frame handed to it within the two cycles before
  the descriptor, and fewer earlier dropped frames not yet confirmed back through
  ``TBL_BM_STATUS`` than the walk queue's 16 entries, so that the join cannot have waited for
  room in it). Each line prints the measured minimum and maximum and "match" only when both
  are the chapter's figure; a mismatch is an error. Every run must measure the cell read and
  the dequeue latency; ``smoke``, ``random`` and ``sameq`` must also measure the bypass
  latency, and ``smoke`` and ``random`` the descriptor-to-enqueue latency. A latency a run
  must measure and has no sample of is an error; the others print "not measured in this run
  (not one of its measurements)".

.. list-table::
   :header-rows: 1
   :widths: 12 22 40 26

   * - run
     - target, seed, frames
     - what it checks
     - coverage goals
   * - ``smoke``
     - bmqm, 1, 300
     - On an idle pair (no bus gaps, random dequeues stopped, reads stalled for the first two
       measurements):

       * 8 frames whose descriptors are held until 64 cycles after their last word:
         descriptor to enqueue 4 cycles;
       * one frame per start lane, with and without the flush cycle (lane 0 without),
         descriptor first: last word to enqueue 5 cycles, 6 with the flush;
       * 4 frames to empty queues, dequeued in the enqueue cycle: enqueue to dequeue
         response 2 cycles.

       Table accesses on the idle buffer: 4 times, a ``TBL_BM_CELL`` quarter written and read
       back, with another quarter of the cell unchanged, and a ``TBL_BM_LINK`` entry written
       and read back; then 6 error accesses and a leak check. Then 300 random frames with
       table reads beside them.

       Each directed measurement prints a LATENCY line with the measured minimum and
       maximum against the chapter's figure (the last-word figure on two lines, without and
       with the flush cycle).
     - every directed sample taken (8, one per lane, one per lane but 0, 4); queue,
       descriptor and cell table reads while frames are in flight
   * - ``random``
     - bmqm, 7, 2,000 on Lab-min and 3,000 on Edge-switch; bmqm_pd, 19, 1,000. With the
       read hold honoured, 2,000 frames on Edge-switch missed the goal "same-cycle enqueue
       and dequeue on an empty and a one-packet queue" (no case on a one-packet queue, the
       read timing having moved), so that run is longer; the goal is unchanged
     - Phases of 250 frames, each with new values of:

       * core-bus gaps (0/2/10/40 %) and word sharing (0-100 %);
       * dequeue rate (3/20/60/100 %) and same-cycle dequeues (0-50 %);
       * dispatcher idle cycles (0/10/50/85 %);
       * editor events (0-20 %);
       * drop descriptors (0-30 %), long frames (0-30 %) and hot queues (0-90 %);
       * descriptor delays, the four kinds in turn from a random start: all 0 cycles (every
         descriptor before its frame's words), short (20 % 0, 80 % 1-40 cycles), the default
         mix, or mostly long (5 % 0, 35 % 1-40, 60 % 41-600 cycles).

       5 % of frames have error marks. In one phase in five the dispatcher stops for
       200-2,000 cycles and the buffer fills, at most to the flow-control limit. Table reads
       run beside the traffic. In ``bmqm_pd`` the 16 descriptors can all be in use; those
       drops are predicted as above, and no goal of this run requires them.
     - shared words and flush cycles; every start lane; same-cycle enqueue and dequeue on an
       empty and a one-packet queue; editor events passed and held; core-bus back-pressure;
       queue, descriptor, cell and link table reads while frames are in flight; a phase of
       each kind of descriptor delays; a descriptor-to-enqueue sample
   * - ``sameq``
     - bmqm, 3, 6 (repetitions)
     - For each of 0, 1, 2, 3, 4 and 6 packets held in a queue locked against random
       dequeues, the next enqueue to it is dequeued in its own cycle. The dequeue must take
       the new frame when the queue was empty, and the head otherwise. The rest of the queue
       is then dequeued in back-to-back cycles. Repetitions alternate one-cell frames (60-64
       bytes) and frames of the random mix, on four target queues. Then 4 runs of 40 frames
       to one queue without bus gaps, every enqueue dequeued in its own cycle. Light traffic
       of the mix, some of it with drop descriptors, goes to other queues beside it; 64 frames
       per port are allowed at the dispatcher.
     - each of the cases 0, 1, 2 and 3+ at least 6 times, forced and as counted by the
       scheduler; the one-packet case on a one-cell frame; at least 6 bypass latency samples;
       back-to-back dequeues
   * - ``exhaust``
     - bmqm, 5, 600; bmqm_pd, 17, 400
     - Scheduler and reads stopped, so no cell is freed and the free count before every frame
       is known exactly (flow control off).

       * With fewer descriptors than cells (``bmqm_pd``, twice): NPDS + 6 one-cell frames.
         The first NPDS are enqueued and the rest dropped with ``DROP_NO_DESCRIPTOR``, except
         one with a MAC error mark and one with a drop descriptor, which keep their own
         reasons.
       * Four cell scenarios (forward, error mark, drop descriptor, forward): the buffer is
         filled with frames of half to all of a largest frame's cells until 1 to (cells of a
         largest frame - 1) cells are left; ``TBL_BM_STATUS`` must show exactly those free.
         A frame that needs more cells than are left follows, with its descriptor held:
         while its record waits, ``TBL_BM_STATUS`` must show no free cell and one frame
         waiting (it took every cell left and ran out in the middle). Then it is dropped
         with ``DROP_BUF_EXHAUSTED``, its queue drop and interrupt, or with the error mark's
         or the descriptor's reason, and ``TBL_BM_STATUS`` must show the cells that were
         left as free again. A frame of exactly those cells is enqueued (0 free). A
         one-cell frame after it is dropped with no cell (0 free).
       * Race phase: the buffer filled to within one largest frame; then dequeues in every
         cycle and reads with 0-30 % idle cycles, while 600 (400) more frames arrive with no
         gaps and 40 % long frames, without flow control. Each frame may be enqueued or
         dropped with ``DROP_BUF_EXHAUSTED``; all other checks stay.

       A drain and a leak check follow each scenario.
     - 4 frames exhausted in the middle, as the scoreboard counts them from the table reads
       (2 dropped with ``DROP_BUF_EXHAUSTED``, 1 with the error mark's reason, 1 with the
       descriptor's); the exact-fit and the no-cell frame; at least 2
       ``DROP_BUF_EXHAUSTED``; ``DROP_NO_DESCRIPTOR`` where NPDS < NCELLS
   * - ``errors``
     - bmqm, 11, 800
     - Drops at the end of a frame, after its cells were written:

       * 60 frames of 3 cells to the largest with error marks (truncation and MAC error
         alternating), each followed by a 60-200 byte frame of the mix;
       * 60 one-cell frames packed into shared words (sharing 100 %, no gaps), two in three
         with an error mark;
       * 48 drop descriptors: each of the twelve resolver reasons (see the resolver model
         above) four times, in turn;
       * 800 frames with 35 % error marks, 30 % drop descriptors, 25 % long frames.

       Editor events run at 25 % of cycles. The walker must return every cell (leak check).
     - at least 50 each of ``DROP_MAC_ERROR`` and ``DROP_OVERSIZE``; at least 60 error drops
       of two or more cells; each of the twelve resolver reasons on all four of its directed
       drop descriptors; at least 20 editor events passed, some held
   * - ``reset``
     - bmqm, 13, 400
     - Three times: traffic with a dequeue rate of 10-90 % and 0-50 % dispatcher idle cycles
       for 1,000-6,000 cycles, then both units reset for 2-20 cycles in the middle of it.
       The models forget every frame. Checked after each reset: sweep latency, quiet
       outputs, leak check. Then 400 frames.
     - three resets with frames in flight
   * - ``bank``
     - bmqm, 23, 300
     - Two rounds, with the scheduler and the regular reads stopped. One frame (60-192
       bytes) is enqueued to a locked queue. The dispatcher model then reads a random word of
       that frame's first cell, without ``free``, on a random port, in 85 % (second round:
       60 %) of the cycles, so that one bank is read in most cycles. The buffer is filled
       (largest half to full frames first, then the mix) up to the flow-control limit, or
       until 200 held writes have taken a new read's bank. Then there is a read in every
       cycle for 300 cycles and 200 more cycles at the round's rate; every frame must be
       admitted. The repeated reads must return the bytes as sent and the same link entry
       every time. With every frame written, the reads pause for 4 cycles (the read queue
       empties) and then go on in every cycle: a ``TBL_BM_CELL`` read of the read cell finds
       no idle slot of its bank, so after 16 cycles it claims the bank (the probe checks the
       wait and counts the claim); its data must be the frame's bytes. Drain and leak check
       after each round. Then 300 random frames with no dispatcher idle cycles and table
       reads beside them.
     - repeated reads; writes held back; a held write that takes a new read's bank; queued
       reads; writes beside a read of the other bank; new cells placed by the free-count
       rule; the table read's claim in both rounds; queue and cell table reads while frames
       are in flight
   * - ``claim``
     - bmqm, 29, -
     - Scheduler and regular reads stopped; one frame (60-192 bytes) enqueued to a locked
       queue, whose first cell the dispatcher model then reads, without ``free``, in every
       cycle except the cycle after a read hold. Four rounds: the reads pause for 4 cycles
       (the read queue empties) and go on in every cycle; table read A of that cell must be
       answered within 19 cycles of its request (chapter "Buffer manager (BM)", Pipeline and
       latency, and Read hold, Bounds: ``BM_TA_WAIT`` + 3, the claim finds its slot); table
       read B of the same cell follows right after A's answer, while the read queue holds the
       read that A's claim displaced and the reads go on, so it needs the read hold: it must
       be answered within 22 cycles (same sections: served in r+20 with the hold, the
       response two cycles later) and a hold must come while it waits. B's hold comes more
       than 32 cycles after the previous round's, so the gap does not delay it (the 53-cycle
       bound is not exercised). The reads stop after 400 cycles, so that an access that did
       not claim is answered and the run ends. Both answers must carry the frame's bytes.
     - four rounds; a claim seen by the probe; a read hold during B in every round
   * - ``mcast``
     - bmqm, 31, 1,500, ``+mc_pct=50``; bmqm_pd, 59, 800, ``+mc_pct=60``
     - The phases of ``random`` with half the frames (60 % in ``bmqm_pd``) made multicast
       kinds, except the last 60 frames of every phase (so that the descriptor-to-enqueue
       goal of ``random`` finds an enqueue stage free of copies, in a phase of each kind of
       descriptor delays, the long ones that the measurement needs included), over replication
       lists written through ``TBL_MCR_LIST`` before the traffic (Lab-min: all 32 entries;
       Edge-switch: entries 0 to 191 and the last 64, so that groups wrap at the end of the
       list RAM; 4 % of the entries name a port above ``NPORTS``), 8 entries read back, an
       out-of-range index and a ``TBL_MCR_STATUS`` write answered ``err``. Of the multicast
       kinds 70 % are groups (1 to 12 entries, ``excl_src`` random; 8 % a group of three
       entries of one port sent from that port, 4 % a group of two missing ports), the rest
       forwarded frames with mirror and/or copy to the CPU port; 15 % of the groups also
       mirror, 15 % also copy to the CPU port, half the CPU copies with ``TRAP_COPY``. Every
       copy checked by the replicator model (above), read back byte for byte and
       dereferenced by the dispatcher model. At the end ``TBL_MCR_STATUS`` frames taken, copy
       requests and all-excluded frames equal the model's counts.
     - the goals of ``random``; list copies enqueued; unicast copies; mirror and CPU copies;
       the ingress port excluded (``excl_src`` set) and kept (clear); a frame whose every
       candidate is excluded; entries of missing ports; error marks on multicast frames of two
       or more cells; every copy read with one dereference; in ``bmqm_pd`` copies dropped
       with ``DROP_NO_DESCRIPTOR``
   * - ``adm``
     - bmqm, 37, 0
     - Admission frame by frame (scheduler stopped, reads stalled, each frame's outcome and
       60 cycles for the walker before the next), against the test's own model of the
       chapter's decision (``occ`` and ``pocc`` from the frames admitted so far, ``F`` = cells
       less those held less the frame's own, ``S`` = ``F`` less the reserve sum, the alpha
       shift, reserve, port limit). Written and read back: queue A ``ALPHA`` 5 (1/4,
       Lab-min) or 1 (1/64, Edge-switch) with reserve 4; queue C ``ALPHA`` 12 (closed) with
       reserve 6 (Edge-switch 40); port 2 limit 10 cells (80). Phases: frames to A until it
       is cut 3 times (backlogged queue cut at its threshold); to C until 3 drops (reserve
       only); to two queues of port 2 until 3 drops (port limit); 6 multicast frames to a
       group of 4 entries (A's port and queue, port 2, port 3, A's port again) with a copy to
       the CPU port, each copy predicted in copy order. ``TBL_BM_ADM`` free cells, reserve sum
       and shared pool against the model four times. Then the reset configuration again and
       the backlog drains.
     - A admitted more than 3 times and cut 3 times; C admitted and cut 3 times; port limit
       admitted and cut 3 times; copies admitted and dropped (``mc_drop`` with
       ``DROP_ADMISSION``); a unicast ``DROP_ADMISSION`` with its queue drop
   * - ``bound``
     - bmqm, 41, 300, ``+mc_pct=30``
     - Three rounds: the scheduler stopped; the dispatcher reads the first cell of one
       enqueued frame in every cycle except the cycle after a read hold (no ``free``, no
       ``deref``), while frames (30 % drop descriptors, 30 % multicast kinds; Lab-min 60 to
       384 bytes, Edge-switch 1,519 bytes to the largest frame) are written until five
       eighths of the buffer are taken (the bank that is not read runs out, and new cells
       must go to the read bank), at most 300 frames a round. Every
       frame must get its outcome under the reads; then ``TBL_BM_STATUS`` must show nothing
       waiting for the walker within 2 x 96 cycles per dropped cell so far. At the end the
       longest run of cycles one cell write was held back (probe) must be at most
       ``BM_CLAIM_MAX`` = 96.
     - read holds; held writes; dropped frames under the reads; multicast frames under the
       reads
   * - ``errors_mc``, ``exhaust_mc``, ``reset_mc``
     - bmqm, 43 / 47 / 53, 600 / 600 / 400, ``+mc_pct=40``
     - ``errors``, ``exhaust`` and ``reset`` with multicast kinds among the frames: error marks
       on the last word of multicast frames after their cells were written (frame dropped at
       the join and counted once, no frame to the replicator, no copy, every cell back); in
       ``exhaust`` the frame that runs out in each scenario is a multicast kind; in ``reset``
       the lists are written again after each reset.
     - those of the run, and: multicast frames with an error mark after two or more cells;
       multicast frames exhausted in their middle, 3 times; a reset with multicast frames not
       yet released
   * - ``rate``
     - bmqm, 61, -
     - The write rate under reads of one bank (architecture chapter: one cell write plus one
       cell read per cycle; chapter "Buffer manager (BM)", Function, Two banks). The
       scheduler is stopped; one frame (60-192 bytes) is enqueued to a locked queue, and the
       dispatcher model reads a random word of its first cell (no ``free``) in a set share of
       the cycles and issues no other read. Long frames follow back to back: half of them
       the largest frame, the others half the largest frame to the largest, each on lane 0 of
       a new word (no shared word, no flush cycle), the descriptor when the frame is placed,
       no bus gaps. Half the time a frame is forwarded to the locked queue while a quarter
       of the buffer is left for such frames; the others are dropped by their descriptor (the
       walker returns their cells while the reads go on). Two windows of 2,000 cycles, after 300
       cycles at their share: reads of the bank in 55 % and in 70 % of the cycles. In each
       window the test counts the words taken, the cycles a word waited for ``o_rdy`` and
       the cycles without a word offered; it asserts one word taken in every cycle (the
       budget of one core word per cycle while the input offers one: no input hold), a word
       offered in every cycle (else the measurement is void) and reads of the bank in at
       least half the cycles. Each window prints a RATE line (cycles, first cycle, read
       share, words, waits, words per cycle against the budget). After the windows, under
       the reads, every quarter of the first four frames of the locked queue holding frame
       bytes is read through ``TBL_BM_CELL`` along its chain (``TBL_BM_LINK``) and compared
       with the frame as sent; then the reads stop and the frames are read back.
     - two windows; frames started in each; frames forwarded and dropped under the reads;
       cell quarters read through ``TBL_BM_CELL`` under the reads
   * - ``reserve``
     - bmqm, 67, 200
     - Half the buffer's cells held by live multicast frames (chapter "Buffer manager (BM)",
       Multicast references, release queue; Join: the join never waits on the release
       queue). Forwarded frames of 60-128 bytes (one or two cells) with a copy to the CPU
       port, one per two cells of the buffer (Edge-switch 8,192, Lab-min 128): their unicast
       copies go to one queue of a MAC port locked against dequeues, their CPU copies are
       dequeued and read, so every frame stays live. Then 200 unicast frames of
       60-512 bytes to every other queue, dequeued and read. In each phase the join must
       keep taking frames: every multicast frame handed to the replicator, every unicast
       frame with its outcome, and never 2,000 cycles without one while frames are pending,
       with none released. With everything else idle, ``TBL_BM_ADM`` must show the model's
       live frames (every frame handed over), no release-queue entry and no final waiting;
       16 of the live frames' cells are read through ``TBL_BM_CELL`` against the frames as
       sent. Then the queue is unlocked, every copy read and dereferenced, every frame
       released (the most release-queue entries seen in ``TBL_BM_ADM`` is printed), and the
       leak check reads every cell back and the reference state clean. Where a phase fails,
       the queue is unlocked at once and the run drains.
     - every frame live at once in ``TBL_BM_ADM``; the unicast frames behind them; cell
       quarters read through ``TBL_BM_CELL``; every copy read with one dereference

Not covered
~~~~~~~~~~~

* The service timing of ``TBL_QM_PD``, which is served in a cycle without a dequeue request.
  Only the answer is checked, and it may take up to 20,000 cycles.
* The ``TBL_BM_LINK`` slot claim: a link write that stalls the writer after 16 cycles, and a
  link read that waits for a cycle without a cell read. Link entries are written only on the
  idle buffer (``smoke``) and read beside the traffic; only the answer is checked.
* The ``TBL_BM_CELL`` claim against a waiting write: the probe checks it whenever it
  happens, but only the claims against reads (``bank``, ``claim``) are goals.
* Read hold: only its spacing, its pulse shape and the dispatcher model's side (no read after
  it) are checked in every run, and the ``claim`` run's bound with it. Not measured: a held
  write's wait against its bound (19 cycles from its first held cycle, 50 while the gap
  runs), the link read's 21 cycles with the hold, and the 53-cycle bound of an access whose
  hold waits for the gap. A hold that BM raises without need is not detected. The outcome
  assertions inside ``ita_bm_hold`` run in every run but are the design's own.
* Table writes of cells and link entries under traffic.
* Which RAMs the write of a frame's last cell takes on Lab-min: the probe accepts the RAMs of
  any number of a cell's first words, and does not know the frame's length, so a write of all
  four RAMs for a shorter last cell is not found (the bytes past a frame's end are not
  defined, and no port shows them). Run on a copy of the unit with that fault: ``smoke`` and
  ``rate`` on Lab-min passed.
* BM throughput with valid held high is measured by ``rate`` only, for frames on lane 0 of a
  new word (no shared words, no flush cycles) under reads of one bank in 55 % and 70 % of the
  cycles; not under reads of both banks, nor with a table access claiming a bank. The
  last-word-to-enqueue latency while a write is held back is not measured; the latencies are
  measured on an idle pair only.
* What the units do with the frames in flight at a reset: the models forget them. Only the
  state after the init sweep and the traffic after it are checked. The two units are always
  reset together.
* ``DROP_NO_DESCRIPTOR`` in a shipped configuration, where it cannot happen. It is reached
  only with the 16-descriptor pool of ``bmqm_pd``.
* In ``exhaust``, the cycle in which a frame runs out: the table reads show the free cells
  before it and none left while its record waits, not the word at which the writer found
  none. The race phase accepts either outcome for every frame and counts no exhaustion in
  the middle.
* A full walk queue (admission and then input waiting for the walker): no goal requires it.
* Multicast: the reference count is seen only from outside (every cell back, ``TBL_BM_ADM``
  empty at quiescence, no cell shared by two live frames); the reference RAM is not read (no
  table shows it). A copy read to its end and dereferenced before the enqueue stage posted the
  frame's final happens when the scheduler dequeues a copy in its enqueue cycle, but no goal
  counts it. The release queue is never filled near its size: in ``reserve`` the walker
  keeps up with the releases (the most entries seen is printed, not a goal); a full final
  FIFO is not a goal either. Writes of list entries while
  frames use them are not driven (the lists are written before the traffic). The claim of a
  ``TBL_MCR_LIST`` read under a candidate issue in every cycle is not driven: the lists are
  read back on an idle replicator only. ``TBL_MCR_STATUS`` is read at quiescence only (and
  its counts compared in ``mcast``). QM's occupancy outputs (``o_q_cells``,
  ``o_port_cells``) are connected to BM but not compared with the model; ``o_buf_used`` is
  checked at quiescence only. The last-word-to-enqueue figure is measured by ``smoke`` on an
  idle pair only; the scoreboard's own measurement of it under traffic finds no frame that
  meets its conditions in the registered runs (printed as not measured).
* Admission: only in ``adm``, frame by frame on a stopped scheduler; decisions under traffic
  with dequeues (where QM's counts and the free count lag by the chapter's cycles) are not
  predicted; every other run keeps the reset configuration. ``ALPHA`` codes exercised: 5 or 1
  (by configuration), 12, and 0; not every code.
* Wait bounds (``bound``): the held write's bound (probe) and the walker's (all dropped cells
  back within 2 x 96 cycles per cell) under a read in every cycle but the holds. The wait of a
  final is not exercised: the stream of reads carries no dereference. The table-access
  bounds under the stream are those of ``claim``.
* What the units do with multicast frames in flight at a reset is not checked beyond the
  state after the sweep (as for unicast frames).
* Inputs that the units assert against: a descriptor without a credit, a dequeue of an empty
  queue, a read of a free cell, frames shorter than 60 bytes or longer than the largest
  frame. None is driven.
* The wrap of the 32-bit timestamp (the cycle watchdog ends a run at 4,000,000 cycles).

Multicast, admission and wait bounds: results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test TB="bmqm bmqm_pd" CFG=lab`` and ``make test TB=bmqm CFG=edge`` ran with the runs
of the tables above (registered seeds only). After a last change of the scoreboard's
descriptor-to-enqueue measurement (it now leaves out frames that may have waited for room in
the walk queue; the samples it keeps are a subset of the earlier ones) the runs that measure
that figure (``smoke``, ``random``, ``mcast``) ran again on both configurations. Lab-min: 16 of
17 runs passed. Edge-switch: 12 of 14 passed. The runs that fail:

* ``bmqm/lab/smoke``, ``bmqm/edge/smoke``: reset release to the replicator's ``o_init_done``
  took 32 cycles on Lab-min and 4,096 on Edge-switch; the replicator chapter (Pipeline and
  latency, and Init sweep: one cycle after the last of ``REP_ENTRIES`` entries) gives
  ``REP_ENTRIES`` + 1 = 33 and 4,097. The figure is printed by every run and asserted only in
  ``smoke``.
* ``bmqm/edge/mcast``: the run's coverage goal "descriptor-to-enqueue measurement" (taken over
  from ``random``) was not reached: the run ends after 70,261 cycles, with one window without
  multicast kinds, and no frame in it met the measurement's conditions. A defect of the
  run's stimulus, not a disagreement with a chapter: every copy check of the run passed
  (382 frames to the replicator, 1,646 copies enqueued and read back, ``TBL_MCR_STATUS``
  equal to the model's counts, no leak).

The ``mcast`` stimulus since: the windows without multicast kinds are the last 60 frames of
every phase instead of 10,000 of every 40,000 cycles, so that each kind of descriptor delays
(the long ones among them) has such a window whatever the run's length in cycles. Then
``make test TB="bmqm bmqm_pd"`` (both configurations, the committed tree with this bench
change): 31 of 31 runs passed, ``bmqm/edge/mcast`` and both ``smoke`` runs included (the
replicator's ``o_init_done`` after 4,097 and 33 cycles). ``mcast`` descriptor to enqueue 4
cycles, minimum and maximum, over 11 samples (Edge-switch, 105,182 cycles, 434 frames to the
replicator, 1,968 copies enqueued and read back with one dereference each) and 68 (Lab-min,
463 frames, 1,876 copies); ``bmqm_pd`` ``mcast``: 11 samples, 310 copies dropped with
``DROP_NO_DESCRIPTOR``; ``TBL_MCR_STATUS`` equal to the model's counts in all three.

Figures printed by these runs (each a minimum and maximum equal to the chapter's figure,
``make test TB=bmqm``, both configurations): descriptor to enqueue 4 cycles (``smoke``,
``random``), last word to enqueue 5 and 6 with a flush cycle (``smoke``), join to the
enqueue-stage outcome 3 (every run with unicast frames), copy request to its result 3 (checked
on every request of every run), cell read 3, dequeue 2, bypass 2. Run ``bound``: the longest
run of cycles one cell write was held back under the stream of reads was 31 cycles on both
configurations (bound ``BM_CLAIM_MAX`` = 96), with 74 read holds on Lab-min and 9,537 on
Edge-switch; the walker had returned every dropped frame's cells at most 594 (Lab-min) and
51,266 (Edge-switch) cycles after the last outcome of a round, within the test's bound of
2 x 96 cycles per dropped cell. Run ``mcast``, Lab-min: 412 frames to the replicator, 1,579
copies enqueued and read back with one dereference each, 21 frames with every candidate
excluded, ``TBL_MCR_STATUS`` equal to the model's counts; ``bmqm_pd`` ``mcast``: 443 copies
dropped with ``DROP_NO_DESCRIPTOR``. Run ``adm``: queue A cut at its threshold 3 times after
19 (Lab-min) and 14 (Edge-switch) admitted frames; ``TBL_BM_ADM`` equal to the model's free
cells, reserve sum and shared pool at all four reads.

Deliberate test bugs (mutants), to see whether the bench notices them. Each was applied to a
copy of the unit's files outside the project tree and built with the bench on Lab-min; none is
a switch in the design and none is a make target, so they are not repeatable from the project:

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - run
     - outcome
   * - replicator: a list entry's copy to the CPU port without ``trap_hdr``
     - ``mcast``
     - caught by the scoreboard (the copies' enqueue fields differ from the model's)
   * - buffer manager: the reserve ignored in the admission decision
     - ``adm``
     - caught by the scoreboard (``DROP_ADMISSION`` where the model admits, ``TBL_BM_ADM``
       differs)
   * - buffer manager: a multicast frame released one dereference early
     - ``mcast``
     - stopped by the design's own assertion (``ita_bm_ref``, update of a head that is not
       live) at cycle 8,975; none of the bench's checks had fired by then, so the bench itself
       did not catch it within that time (the early release shows in the bench only once a
       freed cell is written again while a copy still reads it)

The first two ran against the replicator before its tag-VID change (``prio_tag``); the log of
the second also showed copies whose outer-tag operation differed, from that change, which the
model has followed since.

Bank organization, write rate and live multicast frames: results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The results above were measured on the buffer manager before its banks held one cell per
address (a Lab-min cell written word by word into word-addressed banks) and before its
release queue had an entry per cell. With the organization of the chapter "Buffer manager
(BM)" (RAMs, Function), and the probe, the runs ``rate`` and ``reserve`` and the bench's flow
control as described above, this revision ran:

``make test TB="bmqm bmqm_pd"`` (``bmqm`` on both configurations, ``bmqm_pd`` on Lab-min):
35 of 35 runs passed, with no violation of the probe in any run. Figures printed by these
runs:

* ``rate``, Lab-min: two windows of 2,000 cycles with reads of bank 0 in 55.7 % and 70.8 %
  of the cycles: 2,000 words taken in each, no cycle in which a word waited, a word offered in
  every cycle: 1.000 words per cycle, the budget. Edge-switch, reads in 53.6 % and 69.3 %:
  the same. ``TBL_BM_CELL`` returned the bytes of every quarter read of the forwarded frames
  under the reads.
* ``reserve``, Lab-min: 128 live multicast frames handed to the replicator in 834 cycles
  with none released, ``TBL_BM_ADM`` 128 live frames, no release-queue entry, no final
  waiting (the model: 128); the 200 unicast frames behind them all had their outcome, the
  longest 294 cycles after their last word (descriptor delays of up to 300 cycles); at most 57
  release-queue entries seen while the copies drained. Edge-switch: 8,192 live frames in
  18,331 cycles, ``TBL_BM_ADM`` 8,192; the longest unicast frame behind them 291 cycles; at
  most 1 release-queue entry seen. Both: every cell back and the reference state clean at the
  end.
* ``bound``: the longest run of cycles one cell write was held back was 29 cycles on Lab-min
  (137 read holds) and 31 on Edge-switch (9,531), bound 96.
* Descriptor to enqueue 4 cycles, minimum and maximum, in every run that measures it
  (Edge-switch ``mcast``: 8 samples); every other LATENCY line matched its chapter's figure.

Two defects of the bench showed in the first runs of this revision and were fixed before the
runs above: ``mcast`` on Lab-min (seed 31) had a frame exhausted where the bench allowed
none, since a status read issued between a multicast frame's last copy read and its release
by the final had let the flow control count its cells as free (the ``TBL_BM_ADM`` read of
Flow control above); and, with the runs' timing changed by that read, ``mcast`` on
Edge-switch had no descriptor-to-enqueue sample, since the measurement required every earlier
dropped frame to be confirmed back (it now requires fewer than the walk queue holds).

The same runs on the buffer manager of the previous revision (cells of Lab-min written word
by word, a release queue of 1,024 entries on Edge-switch and 64 on Lab-min that the join
waits for), in a copy of the project with this bench but the probe of that organization (not
repeatable from the project): 32 of 35 passed. ``rate`` failed on Lab-min, 0.791 and 0.794
words per cycle (the input held in 418 and 412 of the 2,000 cycles) with reads of one bank
in 53.4 % and 70.8 % of the cycles, and passed on Edge-switch (1.000 in both windows);
``reserve`` failed on both configurations, the join taking no frame for 2,000 cycles with 64
(Lab-min) and 1,024 (Edge-switch) live multicast frames; every other run passed.

Deliberate test bugs of this revision, each applied to a copy of the unit's files outside the
project tree and run on Lab-min (not repeatable from the project):

.. list-table::
   :header-rows: 1

   * - deliberate test bug
     - run
     - outcome
   * - bank arbiter: a new cell without a read goes to the bank with fewer free cells
     - ``bank``, ``rate``
     - caught by the probe (count rule)
   * - read pipeline: a cell read of Lab-min enables all four RAMs of its bank
     - ``smoke``
     - caught by the probe (read not on the RAMs of its word)
   * - banks: a cell write enables all four RAMs, also for a frame's last cell that has
       fewer words
     - ``smoke``, ``rate``
     - not caught (both passed): see Not covered

Dispatcher (``dv/tb/ped``)
--------------------------

``ita_ped`` alone, built with ``BM_RD_LAT`` = ``ita_bm_pkg::BM_RD_LAT`` (3), in both shipped
configurations (``make test TB=ped``). With that latency the rate rule of the dispatcher
chapter makes the transmit FIFOs cut-through on Edge-switch and store-and-forward on
Lab-min; the bench computes the same rule on its own and prints the mode. The clocks are core
1,600 ps (625 MHz), every MAC port 2,560 ps (390.625 MHz) and ctrl 5,000 ps (200 MHz). Each
MAC port's clock starts at its own phase. With ``+tx_mix`` the MAC ports get periods of 2,560,
5,120, 3,200, 2,560, 4,000, 2,560, 5,120 and 3,200 ps (ports 0 to 7; Lab-min uses the first
four). The bench drives the core-side inputs on the falling edge of the core clock, and each
MAC model works on the falling edge of its own clock. The bench has no probe: it reads only
the unit's ports.

What the bench plays
~~~~~~~~~~~~~~~~~~~~

* **Queue manager and scheduler** (``ita_ped_sched``). At most one dequeue response per
  cycle, for a port that holds a dequeue credit (``PED_DESC_SLOTS`` = 2 per port) and, unless
  the test says otherwise, whose ``o_pause`` is low. The descriptor fields are random except
  length, cell count, multicast flag and head cell. Each ``o_credit_ret`` pulse returns one
  credit and marks, one cycle before the pulse, the load of the port's oldest descriptor not
  yet loaded. Checked:

  * no credit is returned that was not taken, none beyond the ports, and none on a port
    without a descriptor waiting;
  * a descriptor that reaches an idle context with an empty FIFO is loaded in its response
    cycle (the credit pulse one cycle later).
* **Buffer manager** (``ita_ped_bm``). A cell store and link RAM, modelled with
  ``BM_RD_LAT`` = 3 from the chapters "Buffer manager (BM)" and "Interfaces between units".
  Each frame is written into free cells at random places; its unused bytes are random, and
  the link entry of its last cell is not written. Every read request is checked against the
  walk that the dispatcher chapter gives for the port's oldest frame not yet read:

  * one read per core word, in cell order, with the right cell and word index;
  * ``free`` on the last read of each cell of a unicast frame, and never for multicast;
  * ``last`` on the frame's final read only;
  * never a read of a free cell, never a read for a port without a frame.

  Each read is answered exactly 3 cycles later with the word, the request's port and
  ``last``, and the link entry (random for the last cell). A freed cell returns to the pool
  1-31 cycles later, so cells are reused in new places. The cells of a multicast frame return
  after the final read of its last copy.

  The model also drives ``i_rd_hold``: a one-cycle pulse, driven with the read response for
  the whole cycle as BM's register output is, in a cycle chosen at random
  (``+hold_pct``: that percent per cycle once the gap allows, 10 by default) and never
  within 32 cycles of the previous hold (chapter "Buffer manager (BM)", Read hold, Spacing).
  A read request in the cycle after a hold is an error (dispatcher chapter, Function, read
  hold), checked by the model per cycle and by an assertion in the bench top
  (``a_hold_no_read``). The unit is built with ``BM_HOLD_GAP`` = 32. Holds stop during a
  core reset. Every run with holds requires some while frames are being read; the summary
  prints the holds, those while frames were read and the violations.
* **Control unit.** The transmit enables, flipped at random by the tests that ask for it,
  and a table-access master. ``TBL_PED_NHOP`` is a real table now; the test plan of the packet
  editor describes its checks. A request for any other table id must get no
  answer, and ``o_ta_rsp`` must be zero outside a response.
* **Event merge.** ``i_evt_drop_busy`` high at random (``busy_pct``).
* **MACs** (``ita_ped_mac``, one per MAC port in its tx_clk, and one for the trap stream in
  ctrl_clk). Each drives random ``tready``, a pause level toggled at random (held 40-400 port
  cycles, a set share of the time high; never on the trap stream) and resets of its own
  domain.

Where the expected values come from
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard (``ita_ped_sb``), the MAC monitors and the environment are written from the
dispatcher chapter (Function, Pipeline and latency, Resets, Tables) and the shared package.

* **Frames.** Per port the frames are expected in dequeue order. A frame to a MAC port whose
  transmit enable was low in the cycle of its load is discarded: it never reaches the port,
  and it is counted on ``o_evt_drop`` as ``DROP_TX_DISABLED`` with its length. The drop events
  come in the order of the final reads. Each event is first shown in the cycle its frame's
  final read is on ``o_rd_req``, or in the cycle after the previous event was taken, and
  stays unchanged while the merge is busy. Every other frame reaches its port byte for byte
  and in order, with ``tuser`` on its last beat exactly when the descriptor's cell count does
  not match its length.
* **Trap header.** On the CPU port each frame is preceded by the 16-byte trap header, built
  by the bench from the layout in the shared package ("CPU trap header"):

  * byte 0: trap reason;
  * byte 1: ingress port;
  * bytes 2-3: length;
  * bytes 4-5: trace id;
  * bytes 6-7: drop reason;
  * bytes 8-11: ingress timestamp;
  * bytes 12-15: zero.

  Multi-byte fields are most significant byte first.
* **Transmit events.** ``o_evt_tx`` comes from the transmit side, after the MAC took a sent
  frame's last beat, with ``idx`` = port and ``bytes`` = the stream length (the edited
  length, plus 16 on the CPU port); its bounds, the aborts and the trace records are checked
  as the test plan of the packet editor lists them. No ``o_evt_tx`` comes for any other
  frame.
* **Stream rules** (every MAC monitor):

  * a beat that was not taken stays unchanged;
  * ``tkeep`` is full before the last beat, and contiguous from bit 0 on it;
  * ``tuser`` comes only with ``tlast``;
  * once a frame's first beat is taken, ``tvalid`` stays high until its last beat is taken
    (no underrun). The exceptions are a frame that a core reset ends and a reset of the
    port's own domain;
  * a frame that starts from an idle stream does not start while the pause level that the
    unit saw was high.

  ``o_irq_underrun`` must never pulse.
* **Pause crossing.** The dispatcher chapter gives 2 to 3 core cycles from ``i_tx_pause`` to
  ``o_pause`` (the two-flop synchronizer). The bench counts core rising edges from the change
  of ``i_tx_pause[p]``: the first edge after the change, which samples the new level, is
  cycle 1, as a registered output that changes at the first edge after its input does has a
  latency of 1 in the chapter's tables. ``o_pause[p]`` must take the new level at the second
  or third edge (in time: more than one and at most three core periods after the change),
  never earlier, never later, and is never set for the CPU port (checked from the fourth
  cycle after a core reset). The summary prints the measured minimum and maximum as a
  LATENCY line against the chapter's figure; every run with pause toggling requires samples.
* **Core reset.** From the second cycle of a core reset, no read request, credit, event,
  table response or underrun pulse may appear. The models forget every frame, as the queue
  and buffer managers would in the same reset. At the reset each MAC model tells whether a
  frame is in progress on its stream: its first beat was taken, or a beat is shown that is
  not taken yet. That frame must end (the dispatcher chapter, Resets: "a frame it is sending
  is ended with one extra beat"): complete, or cut after a multiple of 8 bytes and ended with
  the abort beat (``tlast``, ``tuser``, ``tkeep`` = 0x01, data zero); an owed frame holds up
  the drain and fails the run if it never ends. Since the two-entry output slice leaves
  before the abort beat, behind a frame that completes (or with none in progress) the next
  frame may show as its first beat and the abort beat. Anything else from before the reset
  is an error; a reset of the port's own domain excuses the owed frame.
* **Port reset.** After a reset of a port's domain, the MAC model drops the frame that it was
  receiving. Frames whose first read came no later than 8 core cycles after the release of
  that reset may be missing, and every later frame must arrive.
* **End of run.** A drain waits until the scheduler and the buffer model are idle, no frame
  is owed, and every MAC has been idle for 400 core cycles, with pause released. Then:

  * every cell is back in the pool;
  * every port holds its 2 dequeue credits;
  * no frame is expected except discarded frames and frames excused by a port reset;
  * no drop or transmit event is owed.

  The watchdogs are 3,000,000 core cycles and 40,000 cycles without progress.

Frame mix of the tests, unless a run changes it: lengths as in the BM/QM bench (60 bytes to
the largest frame, 10 % above 1,518 bytes); 12 % to the CPU port; 8 % multicast, with copies
to 2 to 4 different ports (the CPU port possible), read by reference; 3 % with a wrong cell
count (0 to twice the cells + 2). Every run starts with every domain in reset: each port and
ctrl domain for 4 of its cycles, the core for 8 cycles.

Runs
~~~~

Every run except ``smoke`` drives read holds (10 % per cycle once the gap allows, unless the
run says otherwise) and has the goal "read holds while frames are read" besides those listed.

.. list-table::
   :header-rows: 1
   :widths: 12 14 48 26

   * - run
     - plusargs
     - what it checks
     - coverage goals
   * - ``smoke``
     - seed 1, 150 frames
     - On every port, the CPU port included, three frames one at a time on an idle unit
       (60-64 bytes, 129-256 bytes, random length):

       * dequeue response to first read: 1 cycle;
       * every read while the egress credits last (the first 4 reads on Edge-switch, 8 on
         Lab-min: two cells, at least four words, with the egress FIFO empty at the start):
         the next word of a cell 1 cycle after the one before (Lab-min), the first read of
         each next cell ``BM_RD_LAT`` + 1 = 4 cycles after the first read of the cell
         before (the next-cell loop). Later reads wait for the credits that the gearbox
         returns and are not timed.

       Two 60-64 byte frames queued on a port: the second frame's first read comes 1 cycle
       after the first frame's final read. This runs once on every port with its transmit
       enabled, and once on every MAC port with it disabled (both frames discarded). Then one
       discarded frame per MAC port. Then 150 random frames with
       ``tready`` 70 %, pause toggling, merge busy 20 % and a dequeue rate of 50 %. Each
       latency prints a LATENCY line with the measured minimum and maximum against the
       chapter's figure; no sample is an error. No read hold in this run: the chapter's idle
       figures are for a switch without holds.
     - three idle-latency frames on every port; next-cell loop samples (and same-cell
       samples on Lab-min); the final-read-to-next-frame pair on every port, sent, and on
       every MAC port, discarded; at least three loads into an idle context per port
       checked; a drop event per MAC port; trap stream, multicast and bad-count frames
       received; a ``TBL_PED_NHOP`` access; pause changes measured
   * - ``random``
     - seed 2, 900 frames
     - Phases of 150 frames, each with new values of:

       * ``tready`` per port (30/60/90/100 %);
       * pause toggling on each MAC port with a chance of one half, paused 10-60 % of the
         time;
       * dequeue rate (20-100 %); in one phase in four, dequeues go to paused ports too (the
         dispatcher must send them);
       * merge busy (0-40 %);
       * transmit-enable flips: an enabled port disabled with a chance of 1-2 per 1,000
         cycles, a disabled one enabled again with 10 per 1,000;
       * long frames (0-25 %).
     - more than half the frames received; trap stream, multicast and bad-count frames;
       pause changes and cycles held by pause; drop events, some held
   * - ``ratio``
     - ``random`` with seed 3, 600 frames, ``+tx_mix``
     - the random test with the MAC ports at 390.625 MHz down to 195 MHz, each on its own
       clock
     - as ``random``
   * - ``linerate``
     - seed 4, 40 frames, ``+hold_pct=75`` (read holds in most cycles the 32-cycle gap
       allows, near the highest rate)
     - MACs always ready, no pause, no multicast or bad counts.

       * Phase 1: 64-byte frames on every port, topped up to 3 pending per port. After 600 core
         cycles of warm-up, a window of 4,000 tx_clk cycles. On Edge-switch (cut-through)
         every MAC port must carry a beat in every tx_clk cycle of the window. On Lab-min
         the share is only printed: the dispatcher chapter says four ports at line rate
         cannot be sustained there.
       * Phase 2: largest frames on every port, 40 in all, with port 0 disabled, so its
         discarded frames compete for the read slots. No started frame may be underrun.

       Both phases run with the read holds, so the window and the no-underrun check include
       the read cycles the holds take (the chapter's rate rule counts one lost read in 32).
     - the window complete on every MAC port; discarded frames; no underrun; read holds
       while frames are read
   * - ``txdis``
     - seed 5, 500 frames
     - ``tready`` 80 %, pause toggling, merge busy 50 %, and each MAC port's enable flipped
       with a chance of 2 % per cycle: a frame loaded while its port is disabled is read and
       discarded, and one loaded while it is enabled must arrive, whatever the enable does
       later. Then port NPORTS-1 disabled, merge busy 70 %, and 250 frames, three in four to
       that port.
     - more than 50 enable flips; more than 125 drop events, some held; more than 125 frames
       received; pause changes measured
   * - ``trap``
     - seed 6, 300 frames
     - 75 % of frames to the CPU port, 8 % bad counts, 15 % multicast and 4 % long frames.
       Three phases with trap-stream ``tready`` 20, 50 and 100 %; MACs 90 % ready, with
       pause.
     - more than 150 frames on the trap stream; bad-count and multicast frames received (on
       any port); pause changes measured
   * - ``reset``
     - seed 7, 200 frames
     - Traffic with ``tready`` 85 %, pause, merge busy 20 % and enable flips. Three core
       resets of 16-40 cycles, 2,000-6,000 cycles apart. After each, three resets of single
       domains, 300-1,500 cycles apart: first the trap stream's ctrl domain, then two of a
       random MAC port; each from the integration chapter's shortest reset (two ctrl_clk
       cycles, 10 ns: 4 tx_clk or 2 ctrl_clk cycles) to 10 of the domain's cycles. Then 200
       frames after the resets.
     - at least 4 core resets (the one at the start included); at least 9 port resets plus
       one per port at the start; 3 resets of the ctrl domain under traffic (4 with the one
       at the start); a frame in progress at a core reset, completed or aborted; more than
       200 frames received; pause changes measured
   * - ``reset_min``
     - ``reset`` with seed 8, 200 frames, ``+core_rst_min=7 +core_rst_max=7
       +port_rst_max=1``
     - the same with every core reset 7 cycles (11.2 ns) and every port reset at the
       shortest length (4 tx_clk cycles, 10.24 ns; 2 ctrl_clk cycles, 10 ns)
     - as ``reset``

Not covered
~~~~~~~~~~~

* Descriptors of length 0. The chapter marks them ``bad``, but the bench's bad descriptors
  only have a wrong cell count.
* ``BM_RD_LAT`` other than 3 (for example 2): the unit is built and checked with the buffer
  manager's value only.
* MAC clocks faster than nominal: the fastest MAC clock in any run is 390.625 MHz.
* The real buffer manager: it is a model here. Its read path and bank conflicts are checked
  by the BM/QM bench; its throughput by neither bench.
* The editor and the shifter: see the test plan of the packet editor. ``rewrite_t.trap_hdr``
  is not consulted by the unit and not varied by the bench.
* The spacing of reads beyond the egress credits (after the first 4 reads on Edge-switch,
  8 on Lab-min): those wait for the gearbox to return credits, which the chapter does not
  time; only the absence of underrun is checked for them.
* The internal figures of the latency table: dequeue response to the egress-FIFO write (6),
  the transmit FIFO's cut-through threshold (16 beats) and its commit. They are not visible
  at the ports; ``o_evt_tx`` and the read timing are checked instead.
* A frame that starts right behind the previous frame's last beat, with ``tvalid`` high in
  between, is not checked against pause. Only starts from an idle stream are.
* The number of frames excused after a port reset is not bounded.
* A frame whose first beat leaves the transmit FIFO at the core reset but is not yet on the
  stream (the second entry of the output slice, behind a beat not taken): the bench allows
  it as the next frame's first beat and the abort beat, but does not require it.
* Core resets shorter than 7 core cycles, which the integration chapter excludes.
* A transmit underrun. The rate rule excludes it, so the underrun path and
  ``o_irq_underrun`` are only checked never to fire.
* Line rate on Edge-switch is measured with 64-byte frames only; with largest frames only the
  absence of underrun is checked. Lab-min line rate is not a target.
* A descriptor longer than the largest frame, which the unit asserts against. It is not
  driven.
* Multicast copies as the replicator will make them: the bench hands each copy its own
  descriptor with a shared cell chain and counts the copies itself.

Coverage measurement
--------------------

The make targets of these benches do not measure RTL line or branch coverage; none has been
measured for them.

What was run for this chapter
-----------------------------

``make test TB="bmqm bmqm_pd ped"`` (both configurations of each target) ran on the benches
as described, with the read hold honoured by the BM/QM bench's dispatcher model and driven
by the dispatcher bench's buffer model: 34 of 34 runs passed, ``claim`` among them on both
configurations (table read A answered 19 cycles after its request, B 22, one read hold during
B, in every round). Figures printed by these runs:

* every LATENCY line of both benches matched the chapters' figures, among them
  ``i_tx_pause`` to ``o_pause`` 2 core cycles (minimum and maximum) in every run with pause
  changes, and the next-cell loop 4 cycles within the egress credits;
* ``exhaust``: 4 frames exhausted in the middle, seen through ``TBL_BM_STATUS``, on each
  configuration;
* ``ped`` ``reset`` and ``reset_min``: every frame in progress at a core reset ended with
  the abort beat (10 to 18 per run), none completed, no next frame's first beat was seen
  behind one;
* ``linerate`` (with read holds near the highest rate): on Lab-min a beat in 65.1 % of the
  tx_clk cycles of the window on each MAC port; this is a report, not a target. On
  Edge-switch every tx_clk cycle of the window carried a beat on all eight MAC ports;
* no read request came in the cycle after a read hold in any run of either bench, and no
  underrun.

Not run for this chapter: coverage measurement, any seed other than the registered ones.

The replicator and admission runs (``mcast``, ``adm``, ``bound``, ``errors_mc``,
``exhaust_mc``, ``reset_mc``) and the changes for the new ports of BM and QM were run after the
text above; their results are in `Multicast, admission and wait bounds: results`_.
