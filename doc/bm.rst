Buffer manager (BM)
===================

The buffer manager joins the parser's words with the resolver's descriptors, writes every
frame into 64-byte cells as its words arrive, admits the frame at its end (enqueue to the
queue manager) or drops it, serves the editor's cell reads and frees unicast cells as they are
read. It owns the packet buffer, the two free lists and the link RAM (cell -> next cell of its
frame). Top module ``ita_bm`` (``rtl/bm/``), parameter ``CFG``.

Files: ``ita_bm_pkg.sv`` (constants, internal types, table layouts), ``ita_bm.sv`` (top:
banks, link RAM, free lists, FIFOs, event merge), ``ita_bm_align.sv`` (frame realignment),
``ita_bm_write.sv`` (cell allocation, linking, frame records), ``ita_bm_arb.sv`` (bank
arbiter), ``ita_bm_rd.sv`` (cell read pipeline), ``ita_bm_admit.sv`` (join and admission),
``ita_bm_walk.sv`` (return of dropped frames' cells), ``ita_bm_ta.sv`` (table access),
``ita_bm_hold.sv`` (read hold towards the editor). The free lists and
the RAM-sized queues are the common cell ``ita_ram_fifo`` (first-word-fall-through FIFO on a
one-read one-write RAM, with an optional fill sweep for free lists).

Function
--------

* **Cells.** A cell is 64 bytes: one core word on Edge-switch, four 128-bit core words on
  Lab-min (a cell write is four word writes to one cell, one per cycle). A cell pointer
  (``cell_ptr_t``) uses the low ``log2(CFG.NCELLS)`` bits: the top one of them is the bank,
  the others the cell index in the bank; the bits above are zero.
* **Two banks**, one-port each, each with its own free list. The write of a new cell goes to
  a bank the cell reads do not use in that cycle; with both banks free of reads, to the bank
  with more free cells (the comparison of the previous cycle's counts). The further words of a
  Lab-min cell go to that cell's bank.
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
* **Write first, admit at the end.** Each cell word is written when the bank arbiter grants
  it. The first word of each cell takes a cell from the granted bank's free list and writes the
  link entry of the frame's previous cell (link[previous] = new). The frame's last cell word
  pushes a frame record (head cell, cell count, exhaustion flag, counted length, source port,
  error marks) into the frame record FIFO (32 entries).
* **Admission.** When a frame record and a descriptor are both at their FIFO heads, the frame
  is dropped with exactly one reason, in this order of precedence, or else enqueued:

  .. list-table::
     :header-rows: 1

     * - condition
       - drop reason
     * - error mark on the last word, truncation
       - ``DROP_OVERSIZE``
     * - error mark on the last word, MAC error
       - ``DROP_MAC_ERROR``
     * - descriptor action ``ACT_DROP``
       - the descriptor's ``drop_reason``
     * - descriptor action ``ACT_GROUP`` (asserted never to arrive in this release)
       - ``DROP_REPLICATION``
     * - no free cell in both banks when a cell was needed (the rest of the frame was
         discarded, not written)
       - ``DROP_BUF_EXHAUSTED``
     * - no free packet descriptor in QM
       - ``DROP_NO_DESCRIPTOR``

  A forwarded frame becomes an ``enq_req_t`` to QM: ``port``/``queue`` from the descriptor,
  ``pkt.head``, ``pkt.ncells``, ``pkt.len`` (counted) from the frame record, the editor's
  fields, source port, trap and drop reasons, trace fields and ``ts_in`` from the
  descriptor, ``mcast`` = 0; QM writes ``ts_enq``. QM's free-descriptor count ``i_pd_free``
  is updated the cycle after QM takes an enqueue, so the admission counts the enqueue it issued
  in the previous cycle against it: an enqueue never meets an empty descriptor pool.
* **Drops** are counted on ``o_evt_drop_core`` (``idx`` = drop reason, ``bytes`` = counted
  length), one per cycle. A forwarded frame dropped for ``DROP_BUF_EXHAUSTED`` or
  ``DROP_NO_DESCRIPTOR`` is also counted on ``o_evt_qdrop`` against its destination queue
  (``idx`` = global queue id = port x NQUEUES + queue): those are the queue-attributable drops
  of this release; admission drops (``DROP_ADMISSION``) join them when the dynamic thresholds
  are built. The editor's drop events (``i_evt_drop_ped``) pass to ``o_evt_drop_core`` in
  cycles without a BM drop; in a cycle with one, ``o_evt_drop_ped_busy`` is high and the
  editor holds its event. ``o_irq_exhausted`` and ``o_irq_no_pd`` pulse with a drop of that
  reason.
* **Freeing.** A dropped frame with cells goes to the walk queue (16 entries); the walker
  pushes its cells back into their free lists, following the link RAM, in cycles where the
  free-list push port of the cell's bank is not taken by a read free and (except for the
  frame's last cell) the link RAM read port is not taken by a cell read or a table read. One
  cell per cycle; a one-cell frame needs no link read, so dropped 64-byte frames return at one
  frame per cycle. A unicast cell is freed by the read that carries ``free`` (the editor sets
  it on the last read of each cell): it enters its bank's free list one cycle after the
  request.
* **Admission thresholds** (dynamic per-queue threshold against the free buffer, with a
  per-queue reserve) are not in this release; they come with the full scheduler. The hook (a
  per-queue occupancy input from QM) is not built either: the admission has a single place
  (``ita_bm_admit``) where the threshold test goes.
* **Multicast.** Multicast reference counts are not in this release (no replicator): BM
  enqueues unicast only, ``mcast`` = 0, and the ``group``, ``copy_cpu`` and ``mirror`` fields
  of the descriptor are not acted on.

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
     - enqueue to QM, at most one per cycle, no ready
   * - ``i_pd_free``
     - in
     - ``pd_cnt_t``
     - QM's free packet descriptors
   * - ``i_rd_req``
     - in
     - ``cell_rd_req_t``
     - cell read from the editor, at most one per cycle, no ready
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
     - table access (``TBL_BM_CELL``, ``TBL_BM_LINK``, ``TBL_BM_STATUS``); ``o_ta_rsp`` is
       all zero between responses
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
   * - ``o_init_done``
     - out
     - 1
     - init sweep finished

Pipeline and latency
--------------------

All figures are core cycles, fixed by construction. No make target measures them yet; the
designer's debug bench printed the two enqueue figures (see `Verification status`_).

.. list-table::
   :header-rows: 1

   * - path
     - latency
   * - cell read request (``i_rd_req.vld``) to ``o_rd_rsp.vld`` / ``o_rd_data``
     - **3** (``BM_RD_LAT``), every request, asserted (``a_fixed_latency``)
   * - last word taken (``i_vld & o_rdy``) to ``o_enq.vld``, descriptor already there
     - **3**; **4** when the last word needs a flush cycle; longer while a write is held back
       by a read (below; each word at most ``BM_W_WAIT`` + ``BM_HOLD_GAP`` + 2 = 50 cycles,
       see `Read hold`_)
   * - descriptor (``i_desc_vld``) to ``o_enq.vld``, frame already written
     - **2**
   * - admission to ``o_res_credit`` and to the drop event
     - **1** (registered, with ``o_enq``)
   * - ``o_res_credit`` to the parser's next result using it
     - the parser's
   * - reset release to ``o_init_done``
     - cells_per_bank + 1 (Edge-switch 8,193; Lab-min 129)
   * - table access request (``i_ta_req.vld``) to ``o_ta_rsp.vld``
     - **3** in an idle slot at once; at most **19** (``BM_TA_WAIT`` + 3) when the claim
       finds its slot; **22** (cell) or **21** (link read) when it needs the read hold; at
       most **53** when the hold must wait for the gap after an earlier one (`Read hold`_)
   * - hold request (a claiming access that a read keeps from its slot) to ``o_rd_hold``
     - **1**; up to ``BM_HOLD_GAP`` - 1 = 31 more while the gap after the previous hold runs
   * - ``o_rd_hold`` (cycle h) to the claimed slot
     - link read in h+1 (no read request in h+1); cell access or held write in h+2 (the
       queued read of h went in h+1)

Idle-latency budget: "join, cell write and admission 3". For a short frame the descriptor
comes after the frame's words (the lookups take longer than the parser's word path), and the
descriptor-to-enqueue figure, 2, applies; for a long frame the last word comes last, 3 (4 with
a flush). "Descriptor and first cell read 4": BM's share is ``BM_RD_LAT`` = 3.

Write path, per word: input slice (registered ``o_rdy``), aligner (funnel: a 2-to-1 select and
an NL-to-1 lane select), writer and bank arbiter (combinational on the slice output and the
read request of the cycle), then the bank RAM's input. The frame record is pushed in the cycle
of the last cell write; the record FIFO shows it the next cycle; the admission is
combinational on both FIFO heads and registers its outputs.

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
   * - packet buffer, 2 banks x 4 (1) RAMs of 128 bits side by side
     - each 128 x 8,192 (128 x 512: 128 cells x 4 words)
     - one-port (``ita_ram_1p``)
     - per bank one access: a cell read, a cell write or a table access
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
     - one push, one pop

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
  one cycle, and goes then. On Edge-switch a write is bound to one bank only when the other
  bank has no free cell, on Lab-min for the second to fourth word of each cell.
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
  pairs. Frames are enqueued in arrival order, so frames from one source to one queue keep
  their order.

Read hold
---------

An access that waited its claim time and still finds its slot taken by the cell reads asks
the editor for one cycle without a read: ``o_rd_hold`` (``ita_bm_hold``). The editor's cell
read arbitration grants nothing in the cycle the hold is high, so no read request arrives in
the next one (:doc:`ped`, "Function", read hold).

* **Requests.** A ``TBL_BM_CELL`` access that waited ``BM_TA_WAIT`` = 16 cycles and whose
  bank the queued read takes (the only thing it does not go before); a ``TBL_BM_LINK`` read
  that waited 16 cycles beside a cell read request (the request has the link RAM read port
  in its own cycle, always); a cell write held back ``BM_W_WAIT`` = 16 cycles in a row (its
  only bank taken by the queued read). A link write needs no hold: it stalls the writer.
* **Timing.** A request in cycle c raises ``o_rd_hold`` in c+1 (a register). Cycle c+2 has
  no read request (the editor's part): the queued read (a request of c+1) goes, a claiming link read takes the
  link RAM read port. Cycle c+3 has an empty read queue: a claiming cell access takes its
  bank before the new read (which is queued, so the read latency stays 3), else the held
  write does (it goes before a new read, as every write held in the previous cycle). The
  outcomes are asserted in ``ita_bm_hold``.
* **Spacing.** From one hold to the next at least ``BM_HOLD_GAP`` = 32 cycles (a gap
  counter; a request waits while it runs). The editor therefore loses at most one read
  cycle in any 32; its rate rule counts that loss (:doc:`ped`, "Rate rule: no underrun").
* **Bounds.** A table access requested in cycle r: served in an idle slot, or claims in
  r+17; with the hold its cell access is served in r+20 (link read r+19), its response two
  cycles later (22, 21 cycles). Where an earlier hold came within the 31 cycles before, the hold waits for the gap, at most 31 cycles: response at most 53 cycles after
  the request. These figures assume the editor honours the hold. A held cell write goes at most ``BM_W_WAIT`` + 3 = 19 cycles after its first
  held cycle when the gap is free, ``BM_W_WAIT`` + ``BM_HOLD_GAP`` + 2 = 50 at most otherwise;
  the cell access has the freed cycle first, so a claiming table access of the same bank in
  that cycle sends the write to the next hold (one table access at a time is open, and it
  claims once).
* **A hold not honoured.** The buffer manager does not depend on the hold for its own
  correctness: a read request in the cycle after a hold is served at the fixed latency like
  any other, the access goes on waiting and raises the hold again once the gap has run.
* **Cost.** One lost read cycle per hold. A hold whose access was served in the meantime
  (the reads paused by themselves) is not taken back. An idle switch raises none: the link
  read, the queued read and the held write all need cell reads.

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
       frames waiting for their cells to be freed, bit 80 init done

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

Fixed read latency; one access per bank per cycle; the write only on a bank it may use; a held
read is queued; descriptor FIFO never overflows; no descriptor, cell read or enqueue before the
init sweep; free counts within the bank size; FIFO push into a full FIFO, pop of an empty head,
count against the entries held; the aligner's framing (no word outside a frame, no start inside
a frame, start lane in range, frame length between 60 bytes and the configuration's largest
frame); the writer's grants; the join (source port, length); no ``ACT_GROUP``; a drop
descriptor carries a reason; destination in range; an enqueue has cells and a free
descriptor; one link writer and one push source per bank per cycle; the editor's event held
while busy; the table-access response two cycles after service; the outcome of a read hold
that the editor honoured (no read request in the cycle after it): a claiming link read
served in that cycle, a claiming cell access in the cycle after, a claiming held write in the
cycle after unless a table access takes a bank then (``ita_bm_hold``). That the editor honours
the hold is asserted in the editor (:doc:`ped`, ``a_hold_no_read``), not here: a read that
comes anyway is served at its fixed latency, and the claim waits as it would without the
hold, which a bench that plays the editor without the hold sees. Simulation only (under ``ifndef SYNTHESIS`` because synthesis has no use
for them): a shadow allocated bit per cell (no cell allocated twice, no cell freed twice, no
read of a free cell); a count of the cycles since the last hold, apart from the gap counter
(holds at least ``BM_HOLD_GAP`` cycles apart).

Known limitations
-----------------

* The walker uses the link RAM read port only in cycles without a cell read request and
  without a table link read. Under a long unbroken stream of cell reads (possible on Lab-min,
  whose egress can exceed its core bandwidth), dropped multi-cell frames wait in the walk
  queue; when the walk queue is full the admission, and then the input, wait. The walker does
  not raise the read hold (it would cost the editor one read per cell of a dropped frame);
  the wait ends with the stream of reads.
* A table access, a claim of which needs the read hold within 31 cycles of an earlier hold,
  waits for the gap: up to 53 cycles from request to response instead of 22.
* The cell write rate is one cell per cycle. Frames just over a multiple of 64 bytes need
  almost twice the cells per byte; at line rate on every port such a mix exceeds one cell
  write per cycle, and the input back-pressures the ingress. This is the specification's
  buffer bandwidth.
* Admission thresholds, multicast reference counts and copies (mirror, copy to CPU) are not
  in this release.

Verification status
-------------------

The read hold (this revision):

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
* Not run: coverage measurement; formal proofs of the hold; the designer's debug bench of
  the earlier revisions (below).

Earlier revisions (before the read hold; not repeated since):

Run by the designer, with a debug bench outside the project (BM and QM together; a core-bus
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
