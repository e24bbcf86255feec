Packet editor and dispatcher (PED)
==================================

The packet editor and dispatcher turns dequeued packets into egress streams: it walks each
frame's cells in the buffer, passes the words through the editor stage boundary and the
dispatcher into per-port egress FIFOs, converts them to 64-bit beats and crosses them into the
port clocks. Top module ``ita_ped`` (``rtl/ped/``), parameters ``CFG``, ``BM_RD_LAT`` (the
buffer manager's cell-read latency in core cycles, ``ita_bm_pkg::BM_RD_LAT`` = 3; the top
level passes BM's value, the default is the same figure) and ``BM_HOLD_GAP`` (the least
number of cycles from one read hold of the buffer manager to the next,
``ita_bm_pkg::BM_HOLD_GAP`` = 32; the default is BM's figure).

This release builds the dispatcher path. The editor (MAC rewrite, VLAN push, pop and rewrite,
MPLS push, pop and swap, TTL and hop-limit decrement, incremental IPv4 checksum) and the
realigning shifter are not built; a pass-through stage (``ita_ped_edit``) holds their place
in the pipeline (see `Editor stage boundary`_).

Files: ``ita_ped_pkg.sv`` (stage record, FIFO entry types, rate rule, trap header layout,
descriptor check), ``ita_ped.sv`` (top: read arbitration, read tag pipeline, drop events,
table access), ``ita_ped_rdctx.sv`` (read context of one port), ``ita_ped_edit.sv`` (editor
stage boundary), ``ita_ped_disp.sv`` (dispatcher), ``ita_ped_eport.sv`` (egress path of one
port), ``ita_ped_gearbox.sv`` (core width to 64 bits, trap header insertion),
``ita_ped_tx.sv`` (transmit side in the port clock).

Function
--------

.. code-block:: text

   i_deq_rsp -> rdctx[p] (descriptor FIFO, frame walk) -> round robin, 1 read/cycle -> BM
   BM data (BM_RD_LAT later) + read tag -> ita_ped_edit -> ita_ped_disp
     -> eport[p]: core-side egress FIFO -> gearbox -> transmit FIFO (ita_async_fifo)
        -> ita_ped_tx -> AXI4-Stream (tx_clk[p]); CPU port: trap stream (ctrl_clk)

* **Descriptors.** Each dequeue response (``deq_rsp_t``: port, queue and the ``qm_pkt_t``
  with head cell, cell count, length, multicast flag, rewrite and header fields, reasons,
  trace fields, timestamps) goes to its port's read context. The context holds a descriptor
  FIFO of ``PED_DESC_SLOTS`` (2) frames; the scheduler holds one credit per slot, so it never
  overflows. A context that is idle with an empty FIFO takes an arriving descriptor directly.
  Each descriptor moved into the context frees a slot: ``o_credit_ret[p]`` pulses.
* **Frame walk.** The context issues one read per core word of the frame:
  ``ceil(len / core_bytes)`` reads, in cell order, ``words_per_cell`` words per cell (1 on
  Edge-switch, 4 on Lab-min; the last cell may use fewer). The first cell is the head cell;
  each further cell's pointer comes back from BM with the first read of the cell before it
  (``cell_rd_rsp_t.next``). ``cell_rd_req_t.free`` is set on the last read of each cell of a
  unicast frame (BM frees the cell after that read); ``last`` is set on the frame's final
  read only (once per frame: BM may count a multicast copy's end by it). Multicast frames
  (``mcast``) never set ``free``.
* **Read arbitration.** At most one cell read per cycle: a round robin (``ita_rr_arb``) over
  the contexts that can read, i.e. whose next pointer is known and which hold a credit of
  their core-side egress FIFO (a read is only issued when the word it returns has a place).
* **Read hold.** In a cycle with ``i_rd_hold`` high the round robin takes no request: nothing
  is granted, ``o_rd_req`` carries no read in the next cycle, and the round robin's turn does
  not move (the context that would have been granted is granted next). The buffer manager
  raises it for one cycle when a table access or a cell write has waited its claim time for a
  slot that the cell reads keep taking (:doc:`bm`, "Read hold"), at most once in
  ``BM_HOLD_GAP`` = 32 cycles. The cost is one read cycle per hold; see `Rate rule: no
  underrun`_.
* **Transmit enable.** ``i_tx_enable[p]`` (``PORT_CTRL.TX_EN``) is sampled when a frame's
  walk starts. A frame of a disabled port is walked all the same (so that its cells are
  freed) but marked ``discard``: its reads need no egress credit and its words are not written
  anywhere. Its final read is granted only with room in the drop event queue; at that grant the
  event (``DROP_TX_DISABLED``, bytes = length) is queued and ``o_evt_drop`` shows it from the
  next cycle, held while ``i_evt_drop_busy``; the top merges it into the event bus's
  ``drop_core`` class through the buffer manager. A frame whose walk has started completes
  whatever the enable does later. The CPU port is always enabled.
* **Frame known bad.** A descriptor whose cell count is not that of its length (or whose
  length is zero) is walked by its length and marked ``bad`` (``ita_ped_pkg::desc_bad``,
  evaluated in the first stage of the read tag pipeline): the frame is sent with ``tuser``
  (abort) on its last beat. With store-and-forward admission at BM no bad frame reaches the
  dispatcher in normal operation; the mark guards against a descriptor corrupted by indirect
  access and is the path a cut-through buffer will use.
* **Egress path per port.** The core-side egress FIFO (``eg_words(CFG)`` words, the credit
  source), the gearbox to 64-bit beats, the transmit FIFO (``ita_async_fifo`` in packet mode)
  into the port clock, and the AXI4-Stream master with ``tready`` back-pressure, ``tkeep``
  (partial on the last beat only) and ``tuser`` on the last beat of an aborted frame.
* **CPU port.** Port ``NPORTS`` takes the same path into ctrl_clk as the trap stream. The
  16-byte trap header is inserted on the 64-bit side, as two beats in front of every frame on
  that port (no core-width shifter): byte 0 trap reason, byte 1 ingress port, bytes 2-3 the
  original length, bytes 4-5 trace id, bytes 6-7 drop reason, bytes 8-11 ingress timestamp,
  bytes 12-15 zero (multi-byte fields most significant byte first; ``ita_pkg``, "CPU trap
  header"). The fields come from the ``qm_pkt_t``; the original length is the descriptor's
  length (frames are not edited in this release). The header is inserted on every CPU-port
  frame; ``rewrite_t.trap_hdr`` is not consulted.
* **Pause.** ``i_tx_pause[p]`` (tx_clk level, 1 = do not start a new frame) acts in two
  places. In the port clock, ``ita_ped_tx`` holds a frame's first beat in the transmit FIFO
  while the level is high, so no frame starts towards the MAC during pause; a frame that has
  started is sent to its end. In core_clk, the level synchronized by the port's one two-flop
  synchronizer (``ita_sync_2ff``) is ``o_pause[p]`` to the scheduler, which stops new
  dequeues for the port, so that frames do not pile up behind a paused MAC.
* **Events.** ``o_evt_tx`` per sent frame, with the dispatcher's write of its last word:
  ``idx`` = port (the CPU port is ``NPORTS``), ``bytes`` = bytes on the egress stream (the
  frame length; on the CPU port plus the 16 header bytes). ``o_irq_underrun``: one-cycle
  pulse on a transmit underrun, which the rate rule excludes (asserted).

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - type / width
     - description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - core_clk and its synchronous reset
   * - ``i_deq_rsp``
     - in
     - ``deq_rsp_t``
     - dequeue responses from the queue manager, at most one per cycle, no ready
   * - ``o_credit_ret``
     - out
     - ``[all_ports]``
     - to the scheduler: one pulse per descriptor slot freed
   * - ``o_pause``
     - out
     - ``[all_ports]``
     - to the scheduler: pause level in core_clk (CPU port 0)
   * - ``o_rd_req``
     - out
     - ``cell_rd_req_t``
     - cell read to BM, at most one per cycle, from a register
   * - ``i_rd_rsp``, ``i_rd_data``
     - in
     - ``cell_rd_rsp_t``, ``[CORE_W]``
     - BM's response and word, exactly ``BM_RD_LAT`` cycles after the request
   * - ``i_rd_hold``
     - in
     - 1
     - BM's read hold, a one-cycle pulse from a register, at least ``BM_HOLD_GAP`` cycles
       apart (asserted): no read is granted in its cycle, so ``o_rd_req.vld`` is low in the
       next (asserted, ``a_hold_no_read``)
   * - ``i_tx_enable``
     - in
     - ``[NPORTS]``
     - transmit enable per MAC port (CTL register, core_clk)
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_PED_NHOP``, see `Tables`_)
   * - ``o_evt_tx``
     - out
     - ``cnt_evt_t``
     - transmitted frame
   * - ``o_evt_drop``, ``i_evt_drop_busy``
     - out / in
     - ``cnt_evt_t``, 1
     - ``DROP_TX_DISABLED`` events, held while busy (merged into ``drop_core`` by BM)
   * - ``o_irq_underrun``
     - out
     - 1
     - interrupt event ``IRQ_PED_UNDERRUN`` (pulse)
   * - ``i_tx_clk``, ``i_tx_rst_n``
     - in
     - ``[NPORTS]``
     - MAC transmit clocks and their synchronous resets
   * - ``o_tx_tvalid``, ``i_tx_tready``, ``o_tx_tdata``, ``o_tx_tkeep``, ``o_tx_tlast``,
       ``o_tx_tuser``
     - out / in
     - per MAC port, 64-bit data
     - egress AXI4-Stream master (tx_clk); ``tuser`` = abort, with ``tlast``
   * - ``i_tx_pause``
     - in
     - ``[NPORTS]``
     - pause level (tx_clk)
   * - ``i_ctrl_clk``, ``i_ctrl_rst_n``
     - in
     - 1
     - control clock and its synchronous reset
   * - ``o_trap_tvalid``, ``i_trap_tready``, ``o_trap_tdata``, ``o_trap_tkeep``,
       ``o_trap_tlast``, ``o_trap_tuser``
     - out / in
     - 64-bit data
     - CPU trap AXI4-Stream master (ctrl_clk), trap header first

Each reset input is the synchronous reset of its own domain (the top synchronizes it with
``ita_reset_sync``). Any of them may be asserted at any time (see `Resets`_).
``i_rd_rsp.next`` feeds the read-request select directly (see `Read contexts`_), so BM drives
``i_rd_rsp`` from a register (it does).

Read contexts
-------------

One ``ita_ped_rdctx`` per port. State: active flag, discard mark, reads and cells left after
the current one (with their "final" flags), word index in the cell, the current cell pointer
(with a valid bit), a next-cell pointer (with a valid bit) and the descriptor.

* **Load and first request in one cycle.** When idle, the context loads the descriptor FIFO
  head, or (FIFO empty) the dequeue response of this cycle directly, and raises the frame's
  first read request in that same cycle: the request logic works on a view of the walk state
  that is the loaded descriptor during the load cycle and the registers otherwise. From the
  length: reads after the first one ``(len - 1) >> log2(core_bytes)``, cells after the first
  one ``(len - 1) >> 6``, bytes in the last word minus one ``(len - 1) mod core_bytes``, and
  the same counts one read on (for a first read granted in the load cycle) from
  ``len - 1 - core_bytes`` and ``len - 65``: one 14-bit subtract per value, all in parallel,
  and compares against constants for the "final read" and "last cell" flags (no divide). After
  a frame's final grant the next descriptor is loaded, with its first request, in the next
  cycle.
* **Pointer.** A cell's first read carries ``want_next`` in its read tag (unless the cell is
  the frame's last). When its response returns, the pointer is the current cell's if the
  context is waiting for it (all reads of the previous cell issued), else the next cell's
  (Lab-min: a cell of four words asks for its successor with its first word, so the pointer
  is back before the cell's last word is read).
* **Request in the arrival cycle.** The context knows from the read tag pipeline (a register)
  that its pointer arrives this cycle, so it requests in that cycle and the arriving
  ``i_rd_rsp.next`` goes straight into the request register; the loop from one cell's read
  to the next cell's read is ``BM_RD_LAT + 1`` = 4 cycles.
* One read in flight per frame walk at a time across cells (no prefetch of pointers); the
  ports interleave in the round robin.

Rate rule: no underrun
----------------------

A started frame must be served at no less than its line rate: 64 bits per tx_clk cycle
(390.625 MHz), i.e. 40 bits or 5 bytes per core cycle, one 64-byte cell per 12.8 core cycles.
In the round robin over ``all_ports`` contexts a requesting context waits at most once for
every other port (asserted, ``a_rd_wait_bound``: granted within ``all_ports - 1`` cycles
without a read hold; a hold cycle is counted apart, below). Without holds, the worst case
between the first reads of two consecutive cells of a frame is

    cell_period = max(words_per_cell x all_ports, BM_RD_LAT + all_ports) core cycles

(the first term: each word of a cell waits for every other port; the second: the pointer loop
of ``BM_RD_LAT + 1`` cycles, then at most ``all_ports - 1`` other grants).

* **Edge-switch** (9 ports, 1 word per cell, ``BM_RD_LAT`` = 3): ``max(9, 12)`` = 12 cycles
  per cell, below 12.8: every started frame is fed faster than it drains, whatever the other
  ports do (discarded frames and the CPU port included). The transmit FIFO therefore runs
  **cut-through**: a frame becomes visible to the transmit side once ``CT_START_BEATS`` = 16
  of its beats (two cells) are written, and every later beat at once. Why two cells: the
  first two cells of a frame may arrive 4 or 12 cycles apart (pointer loop, or the loop plus
  eight other grants), while later cells come at most 12 cycles apart and drain in 12.8; after
  the commit the transmit side holds 16 beats (25.6 core cycles of transmission) ahead of the
  third cell, against at most 12 cycles of arrival spread and 3 to 5 cycles of crossing delay.
  The second cell also leaves room for the future shifter, which may need the next input cell
  before it can give an output cell. The transmit FIFO has 32 entries, twice the threshold.
  A committed entry crosses at one per core cycle, faster than the port clock reads.
* **Lab-min** (5 ports, 4 words of 16 bytes per cell): ``max(20, 8)`` = 20 cycles per cell,
  above 12.8. The 128-bit core (80 Gb/s) is below four 25 Gb/s ports in any case. The
  transmit FIFO therefore runs **store-and-forward**: it holds the largest frame (256 beats
  for 2,048 bytes; 512 entries on the CPU port for the frame and its header) and a frame
  becomes visible only when its last beat is written. An underrun cannot happen; all ports at
  line rate at once cannot be sustained in this configuration.

The choice is made at elaboration (``ita_ped_pkg::cut_through(CFG, BM_RD_LAT)``), and the
transmit FIFO depth with it (``tx_aw``); ``ita_ped_eport`` checks at elaboration that the
FIFO holds twice the threshold (cut-through) or the largest frame (store-and-forward).

**With the buffer manager's read hold.** A hold cycle grants nothing and moves no turn, so
it delays every waiting context by exactly one cycle: one lost read cycle per hold, whatever
the hold was for. Holds come at least ``BM_HOLD_GAP`` = 32 cycles apart (the buffer manager
spaces them; asserted here as an input premise, ``a_hold_gap``), so any stretch of *T*
cycles holds at most ceil(*T* / 32) of them. For *m* consecutive cell periods of one frame,
on Edge-switch,

    T <= 12 m + k,   k <= ceil(T / 32),   hence k <= (12 m + 32) / 31

* one cell period takes at most 13 cycles (0.2 cycles more than its 12.8 of drain): the
  first two cells may arrive 13 cycles apart instead of 12;
* from two periods on the reads are ahead of the drain again (*m* = 2: 25 cycles against
  25.6; *m* = 3: 38 against 38.4; the margin grows by 0.41 cycles per cell on average), and
  on average a cell comes every 12 x 32 / 31 = 12.39 cycles at most.

So the cut-through argument above keeps its form: after the commit, 16 beats (25.6 cycles of
transmission) are ahead of the third cell against at most 13 cycles of arrival spread and
0.2 cycles of later lag; a started frame is never underrun. The elaboration check
``ita_ped_pkg::hold_rate_ok(CFG, BM_RD_LAT, BM_HOLD_GAP)`` requires, for a cut-through
configuration, cell_period x G / (G - 1) x 40 <= 512 bits with G = ``BM_HOLD_GAP``
(Edge-switch: 12 x 32 / 31 x 40 = about 495 bits); it would fail for a gap below 16. On Lab-min
(store-and-forward) no underrun can happen; a hold takes at most one read cycle in 32 from
the port's throughput. In operation a hold comes only while a table access or a cell write
waits for a slot under a read of one bank in every cycle (:doc:`bm`, "Read hold"); the
dispatcher testbench does not drive it yet (see `What was run`_).

``ita_ped_tx`` checks the rule: inside a frame, whenever its output slice could take a beat,
the transmit FIFO must not be empty (``a_no_underrun``); an occurrence also toggles a level
that crosses into core_clk (``ita_sync_2ff``) and becomes ``o_irq_underrun``.

Credits and line rate
---------------------

.. list-table::
   :header-rows: 1

   * - credit or buffer, per port
     - Edge-switch
     - Lab-min
     - source, return
   * - descriptor slots (dequeue credits of the scheduler)
     - 2
     - 2
     - taken at the scheduler's decision, returned at the context load
   * - core-side egress FIFO (read credits)
     - 4 words of 512 bits (4 cells)
     - 8 words of 128 bits (2 cells)
     - taken at the read grant, returned when the gearbox takes the word
   * - transmit FIFO
     - 32 beats (2 x ``CT_START_BEATS``)
     - 256 beats; CPU port 512
     - the gearbox writes while not full

* **Read credits.** A context takes a credit (``ita_credit_cnt``) with every granted read of
  a frame that is sent; the gearbox returns it when it takes the word. Words in flight plus
  words in the FIFO never exceed its depth (asserted, ``a_credit_bound``), so the FIFO never
  overflows and the read path needs no back-pressure. The credit round trip (return, request,
  at most ``all_ports - 1`` cycles of waiting, read, ``BM_RD_LAT``, editor stage, dispatcher)
  is at most 16 core cycles on Edge-switch, 17 with a read hold in it; four words in it are
  about 15 bytes per cycle against the 5 bytes per cycle a port drains. ``eg_words(CFG)`` is
  two cells, at least four words.
* **Descriptor slots.** See :doc:`sch`, "Credits sizing and line rate": a slot returns to
  the scheduler within 13 cycles on Edge-switch, two slots give two frames per 13 cycles,
  and a port takes one 64-byte frame per 12.8 cycles.

Pipeline and latency
--------------------

All figures in core cycles, by construction (``BM_RD_LAT`` = 3). A read hold of the buffer
manager delays every grant that would have come in its cycle by one cycle (at most one in
``BM_HOLD_GAP`` = 32 cycles); an idle switch has none.

.. list-table::
   :header-rows: 1

   * - path
     - cycles
     - detail
   * - dequeue response to read request on ``o_rd_req``
     - 1
     - load and first request in the response cycle, request register
   * - read request to data
     - ``BM_RD_LAT`` (3)
     - BM
   * - data to editor stage output
     - 1
     - ``ita_ped_edit`` (pass-through register; the editor and shifter will take up to 5)
   * - editor stage to the egress FIFO write strobe
     - 1
     - ``ita_ped_disp`` register, write strobe to the port's FIFO
   * - **dequeue response to the first word's egress FIFO write strobe**
     - **3 + BM_RD_LAT** (6)
     - budget of the architecture: "descriptor and first cell read" 4 (dequeue response to
       the data of the first read: 1 + ``BM_RD_LAT``), "editor and shifter" 5 (1 used),
       "dispatcher" 1
   * - next-cell loop (read of cell k to read of cell k+1, one port alone)
     - ``BM_RD_LAT`` + 1 (4)
     - pointer arrival known from the read tag pipeline
   * - final read of a frame to the first read of the port's next frame
     - 1
     - the next descriptor is loaded, with its request, in the cycle after the final grant
   * - egress FIFO write to first beat into the transmit FIFO
     - 2
     - FIFO read (first-word fall-through) and gearbox register; 1 beat per cycle after
   * - commit to first beat visible in the port clock
     - 1 core cycle + 3 to 4 port cycles
     - ``ita_async_fifo``; commit after 16 beats (Edge-switch) or at the frame's last beat
       (Lab-min)
   * - transmit FIFO head to ``tvalid``
     - 1 port cycle
     - output slice (``ita_skid_buf``)
   * - context load to ``o_credit_ret``
     - 1
     - register
   * - ``i_tx_pause`` to ``o_pause``
     - 2 to 3
     - two-flop synchronizer in core_clk
   * - ``i_tx_pause`` to the transmit side
     - 0 port cycles
     - a first beat is not passed to the output slice in a cycle with pause high
   * - final read of a discarded frame to ``o_evt_drop``
     - 1
     - drop event queue (first-word fall-through), then held while busy
   * - last word of a frame to ``o_evt_tx``
     - 0
     - same register stage as the egress FIFO write
   * - underrun to ``o_irq_underrun``
     - 1 port cycle + 4 core cycles
     - toggle, two-flop synchronizer, edge detect, register
   * - table access request to response
     - 1
     -
   * - ``i_rd_hold`` to the cycle without a read on ``o_rd_req``
     - 1
     - no grant in the hold cycle (the request register then loads no read)

With the scheduler and the queue manager, the first word of a frame is written into the
egress FIFO 11 cycles after its enqueue at the queue manager (5 + 6; budget 5 + 4 + 5 + 1 =
15). The whole path's idle latency is printed by ``make test TB=top`` (run ``idle_latency``).

Throughput: one cell read per cycle over all ports; one word per cycle through the editor
boundary and the dispatcher; per port one beat per core cycle from the gearbox, one per port
cycle out of the transmit FIFO.

Timing paths. The longest is the load-cycle request: the queue manager's response register,
a 4-bit port compare, the load select (descriptor FIFO head or response), the request
condition, the round robin over ``all_ports`` requests (a 9-bit carry chain on Edge-switch),
a one-hot select of pointer and read tag, the request and tag registers; in parallel the
14-bit subtracts of the walk counts go into the context registers under the grant select.
The arriving pointer enters the request select from BM's response register through one
2-to-1 multiplexer. BM's read hold comes from a register in BM and masks the round robin's
requests with one AND gate per port in front of it; it arrives at the start of the cycle. The descriptor check (a 14-bit increment and compare) has a stage of its
own in the read tag pipeline. The gearbox selects one 64-bit beat of the word (8-to-1 on
Edge-switch) into the transmit FIFO RAM. None of them holds more than one 14-bit add.

Storage
-------

All FIFOs are common cells; the transmit FIFO's RAM is ``ita_ram_2c`` inside
``ita_async_fifo``, the others are flop FIFOs (``ita_sync_fifo``).

.. list-table::
   :header-rows: 1

   * - storage
     - per
     - Edge-switch
     - Lab-min
     - access
   * - descriptor FIFO
     - port
     - 2 x 253 bits (``qm_pkt_t``)
     - 2 x 253
     - 1 write, 1 read per cycle
   * - core-side egress FIFO
     - port
     - 4 x 521 (word + 9-bit control)
     - 8 x 137
     - 1 write, 1 read per cycle
   * - trap header FIFO
     - CPU port
     - 4 x 128
     - 8 x 128
     - 1 write, 1 read per frame
   * - transmit FIFO (dual clock)
     - port
     - 32 x 70 (``ped_beat_t``)
     - 256 x 70; CPU port 512 x 70
     - 1 write per core cycle, 1 read per port cycle
   * - drop event queue
     - unit
     - 4 x 14
     - 4 x 14
     - 1 write, 1 read per cycle
   * - read tag pipeline
     - unit
     - (``BM_RD_LAT`` + 1) x 278
     - same
     - shift register

The Lab-min transmit FIFOs (17,920 and 35,840 bits) are above 4,096 bits and map to macro
tiles through the RAM wrapper; every other array is below and in flops.

Editor stage boundary
---------------------

``ped_word_t`` (``ita_ped_pkg``) is the stage record: valid, port, first and last word of
the frame, discard, bad, bytes in the last word, and the frame's descriptor (``qm_pkt_t``:
rewrite instruction, presence vector, header offsets, next hop) on every word; the core word
travels beside it. ``ita_ped_edit`` takes one record per cycle and hands it on one cycle
later, unchanged. The editor and the shifter replace it with the same ports: one record in
and one out per cycle, in order, at a fixed latency (up to 5 cycles in the budget). A length
change by the editor will be applied to the record's last-word fields before the dispatcher;
the read credits already allow for one word per read.

Dispatcher
----------

``ita_ped_disp`` registers the word with a write strobe for its port's core-side FIFO
(broadcast data), the trap header into the CPU port's header FIFO with a CPU frame's first
word, and ``o_evt_tx`` with a sent frame's last word. Discarded words are not written.

Egress path
-----------

``ita_ped_eport`` per port:

* ``ita_ped_gearbox`` holds one core word and writes one beat per cycle into the transmit
  FIFO while it is not full; it takes the next word in the cycle of the held word's last
  beat (no bubble). On the CPU port a frame's first word starts with the two header beats.
  Beat: first-beat mark, last mark, abort (``bad`` on the last beat), bytes in the beat minus
  one, 64 data bits. Commit: with every beat from the ``CT_START_BEATS``-th beat of the frame
  on and with the last beat (cut-through), or with the last beat only (store-and-forward).
* ``ita_async_fifo`` in packet mode (commit; rewind unused).
* ``ita_ped_tx`` in the port clock reads beats into a two-entry output slice and drives the
  AXI4-Stream signals from it; it holds a frame's first beat while pause is high.

Resets
------

* **Port clock reset** (``i_tx_rst_n[p]``, ``i_ctrl_rst_n``). The transmit FIFO comes out
  empty and the transmit side idle; the core side may still be writing the tail of a frame, so
  the transmit side drops beats until a frame's first beat. The interrupted frame is lost to
  the MAC (it was counted in ``o_evt_tx`` at the dispatcher).
* **Core reset** (``i_rst_n``). The core side restarts empty (contexts, FIFOs, credits). The
  transmit side sees the core reset through its own ``ita_reset_sync`` (asynchronous assertion
  as in the transmit FIFO, which empties at the same edge); a frame it is sending is ended with
  one extra beat carrying ``tlast`` and ``tuser`` (abort, ``tkeep`` = 0x01, data zero), so the
  MAC sends it with a bad FCS instead of waiting. Beats already in the output slice (two
  entries) leave before it.
* The underrun check is disabled while the core domain is in reset and while the abort beat
  is pending.

Tables
------

``TBL_PED_NHOP`` (0x80, the next hop's rewrite half) belongs to the editor, which is not in
this release: every request for it is answered 1 cycle later with ``err`` = 1 and zero data,
so that software gets an error instead of a timeout. Other table ids: no response
(``o_ta_rsp`` = 0). The unit has no registers of its own; the transmit enables come from
``PORT_CTRL(p).TX_EN`` of the control unit (:doc:`registers`).

Assertions
----------

``ita_ped``: response aligned with the read tags (``a_rsp_aligned``) and for the same port
(``a_rsp_port``), dequeue port in range, read pointer inside the buffer, drop queue never
overflows, drop event held while busy, grant index matches the grant, no read on ``o_rd_req`` in the
cycle after a read hold (``a_hold_no_read``), and the premises of the rate rule: per port
``a_rd_wait_bound`` (a requesting context is granted within ``all_ports - 1`` cycles without
a hold) and ``a_hold_gap`` (read holds at least ``BM_HOLD_GAP`` cycles apart, a check of the
buffer manager's side); their counters exist in simulation only, under ``ifndef
SYNTHESIS``. Elaboration: ``BM_HOLD_GAP`` large enough for the rate rule
(``hold_rate_ok``). ``ita_ped_rdctx``: descriptor FIFO never overflows (the scheduler's credits),
grant only with request, pointer arrives only during a walk and never overwrites a waiting
one, no pointer held while idle, last read in the last cell, read and cell counters agree with
their flags, word index inside the cell, frame length at most the largest frame.
``ita_ped_edit``: one record out per record in.
``ita_ped_disp``: write strobe one-hot, port in range. ``ita_ped_eport``: egress FIFO never
overflows, credits plus occupancy never exceed the depth, header FIFO never overflows (CPU),
transmit FIFO depth against the threshold or the largest frame (elaboration).
``ita_ped_gearbox``: header present with a CPU frame's first word, no write while full, beat
index inside the word, no header beats on a MAC port. ``ita_ped_tx``: no underrun, no frame
start inside a frame (outside a core reset), no frame start while paused, AXI4-Stream beat
stable while not taken, ``tkeep`` full before the last beat. The common cells add theirs
(FIFO, credit counter, arbiter, slice).

What was run
------------

With the read hold (this revision):

* Lint of the whole design, both tops: ``verilator --lint-only -Wall`` and ``slang``: no
  finding; ``verible-verilog-format --verify`` on this unit's files: clean. ``make elab``:
  clean on both configurations.
* ``make test TB="bmqm ped top"`` (both configurations): the 16 runs of ``TB=ped`` pass
  (the top-level run ``interrupts`` on Edge-switch fails, the same way with the RTL before
  the hold, and raises no hold);
  they do not exercise the hold, because the dispatcher testbench does not drive
  ``i_rd_hold`` yet (the simulator ties the open input to 0; a change of the bench is
  requested). In the top-level runs the buffer manager raises the hold on Lab-min (write
  holds; counted in a copy with a debug counter: 10 in ``random_unicast``, 9 in
  ``reset_traffic``) and ``a_hold_no_read``, ``a_hold_gap`` and ``a_rd_wait_bound`` hold
  there; on Edge-switch those runs raise none.
* In a copy of the dispatcher testbench changed to hold every 32nd cycle (the highest rate
  the buffer manager allows; not in the repository, not a make target), both configurations:
  ``linerate`` on Edge-switch sent 4,000 beats in 4,000 port cycles on each of the eight
  ports with the assertions on (no underrun), and every run but ``smoke`` passed; ``smoke``
  failed only its idle-latency figures (dequeue response to first read 2 instead of 1,
  next-cell loop 5 instead of 4 where a hold fell into the measurement), which the chapter
  states for a switch without holds.

Earlier revisions (before the read hold; not repeated since, except as stated above):

* Lint of the whole design, both tops: ``verilator --lint-only -Wall`` and ``slang``: no
  finding in this unit's files; ``verible-verilog-format --verify``: clean.
* ``make test TB=top`` (both configurations): the four runs (``model_parse``,
  ``random_unicast``, ``reset_traffic``, ``idle_latency``) pass on each; ``idle_latency``
  printed 29 cycles (Edge-switch) and 28 (Lab-min) for 64-byte frames, last word at the parser
  input to the first egress FIFO write.
* ``make test TB=ped`` (the dispatcher testbench, written from this chapter by another
  engineer), both configurations: the 16 runs pass.
* ``make test TB=top CFG=edge``: in ``line_rate`` (zero gap) and ``line_rate_25g`` the
  20,000 64-byte frames of each were all delivered with zero drops and a clean scoreboard, but
  every run of that target fails on a parser assertion that fires at the first clock edge,
  before reset (reported to the parser's owner); the line-rate figure is therefore not a
  passing make target yet.
* A development bench of the designer, not part of the repository and not a make target
  (the real queue manager and scheduler with this unit, a behavioural buffer manager with a
  3-cycle read, AXI4-Stream monitors that check every byte, the order per queue, ``tkeep``,
  ``tuser``, the trap header, cell frees, ``o_evt_tx`` and ``o_evt_drop`` counts and bytes,
  and the credits at the end), both configurations: random frames of 60 bytes to the largest
  frame on every port and queue, random ``tready`` (50 to 100 %), pause toggling, descriptors
  with a wrong cell count (abort), transmit disable windows, random ``i_evt_drop_busy``, core
  resets of 16 to 40 cycles and port resets of 1 to 10 port cycles under traffic, idle
  latency (dequeue response to the egress FIFO write strobe: 6 on both configurations, the
  figure above), a strict-priority case, and on Edge-switch 64-byte frames on all eight ports
  and largest frames on all nine ports with the egress always ready (every port busy in every
  cycle of the measurement window).
* Not run: synthesis and timing; coverage; core resets shorter than the crossing's reset
  synchronizers (see below).

Not built yet
-------------

* The editor and the shifter; frames leave unchanged. ``TBL_PED_NHOP`` answers with an error.

Known limitations
-----------------

* Lab-min cannot carry all four ports at line rate (core 80 Gb/s); its transmit FIFOs are
  store-and-forward, which adds a frame's transmission time before the first beat reaches the
  MAC (the measurement point of the idle latency, the egress FIFO write, is before it).
* A frame interrupted by a port clock reset is counted as transmitted.
* A descriptor longer than the configuration's largest frame would never commit in a
  store-and-forward transmit FIFO and stall its port. BM never issues one (it counts the
  length from the words, and the aggregator truncates at the port maximum); the read context
  asserts it (``a_len_max``).
* The transmit and trap crossings rely on the minimum reset length of the integration
  chapter (two cycles of the slowest clock): a shorter core reset with the slow ``ctrl_clk``
  read side of the trap stream could leave the crossing FIFO's pointers out of step.
