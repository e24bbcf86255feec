Packet editor and dispatcher (PED)
==================================

The packet editor and dispatcher turns dequeued packets into egress streams: it walks each
frame's cells in the buffer, passes the words through the editor and the
dispatcher into per-port egress FIFOs, converts them to 64-bit beats and crosses them into the
port clocks. Top module ``ita_ped`` (``rtl/ped/``), parameters ``CFG``, ``BM_RD_LAT`` (the
buffer manager's cell-read latency in core cycles, ``ita_bm_pkg::BM_RD_LAT`` = 3; the top
level passes BM's value, the default is the same figure) and ``BM_HOLD_GAP`` (the least
number of cycles from one read hold of the buffer manager to the next,
``ita_bm_pkg::BM_HOLD_GAP`` = 32; the default is BM's figure).

The unit reads each dequeued frame's cells from the buffer, edits it (MAC rewrite, VLAN
push, pop and rewrite of up to two tags, MPLS push, pop and swap, TTL and hop-limit
decrement, incremental IPv4 header checksum), realigns the rest of the frame by the edit's
length change through a pipelined shifter, and dispatches it into per-port egress FIFOs, 64-bit
beats and the port clocks; the CPU port's frames get the trap header. See `Editor`_.

Files: ``ita_ped_pkg.sv`` (stage record, FIFO entry types, rate rule, trap header layout,
descriptor check, next-hop rewrite half, edit plan), ``ita_ped.sv`` (top: read arbitration,
read tag pipeline, next-hop table and its table access, drop events), ``ita_ped_rdctx.sv``
(read context of one port), ``ita_ped_edit.sv`` (editor: IP edits, header snapshot, rotator,
merge, rebuilt header), ``ita_ped_hdr.sv`` (rebuilt part of the header), ``ita_ped_disp.sv``
(dispatcher), ``ita_ped_eport.sv`` (egress path of one port), ``ita_ped_gearbox.sv`` (core
width to 64 bits, trap header insertion), ``ita_ped_tx.sv`` (transmit side in the port
clock).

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
  (``mcast``) never set ``free``; their final read sets ``deref`` = 1 and ``head`` = the
  descriptor's head cell (BM decrements the frame's reference count held with its head
  cell, :doc:`bm`). ``deref`` and ``head`` are 0 on every other read.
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
  length (a CPU-port frame is not edited). The header is inserted on every CPU-port
  frame; ``rewrite_t.trap_hdr`` is not consulted.
* **Pause.** ``i_tx_pause[p]`` (tx_clk level, 1 = do not start a new frame) acts in two
  places. In the port clock, ``ita_ped_tx`` holds a frame's first beat in the transmit FIFO
  while the level is high, so no frame starts towards the MAC during pause; a frame that has
  started is sent to its end. In core_clk, the level synchronized by the port's one two-flop
  synchronizer (``ita_sync_2ff``) is ``o_pause[p]`` to the scheduler, which stops new
  dequeues for the port, so that frames do not pile up behind a paused MAC.
* **Events.** ``o_evt_tx`` per sent frame, with the dispatcher's write of its last word:
  ``idx`` = port (the CPU port is ``NPORTS``), ``bytes`` = bytes on the egress stream (the
  edited frame length, ``len`` + ``delta``; on the CPU port the stored length plus the 16
  header bytes). ``o_irq_underrun``: one-cycle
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
   * - ``i_router_mac``
     - in
     - ``mac_t``
     - router MAC (CTL ``ROUTER_MAC`` register, quasi-static; the top's net ``router_mac``):
       source MAC of a routed frame whose next hop has ``smac_router`` = 1
   * - ``o_init_done``
     - out
     - 1
     - the next-hop table's reset sweep is done (level; the top ANDs it into init done)
   * - ``i_ta_req``, ``o_ta_rsp``
     - in / out
     - ``ta_req_t``, ``ta_rsp_t``
     - table access (``TBL_PED_NHOP``, see `Next-hop rewrite half`_)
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
  a frame's final grant the context waits for the frame's edit plan (below), then issues the
  frame's bubble slots, then loads the next descriptor with its first request.
* **Plan and bubbles.** The editor's plan for the frame (its number of bubble slots B, 0 to
  2) comes back from the read tag pipeline (``i_plan_vld`` for this port, with
  ``i_plan_bubbles``), three cycles after the frame's first grant, and is held in the context.
  After the final read the context requests one slot per bubble: a bubble needs an egress
  FIFO credit like a read and is granted by the same round robin, but carries no BM read
  (``o_rd_req.vld`` stays low for it; its read tag marks it ``bubble``). A discarded frame
  has no bubbles.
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
  The editor keeps this spacing: a delayed frame (d = 1, `Realigning shifter`_) gives output
  cell k with input cell k + 1, so its output cells are spaced as the input cells, one cell
  later; a bubble slot is requested with the final read's grant (the plan is back by then for
  a frame of two or more cells) and granted within ``all_ports - 1`` cycles, inside one cell
  period. The transmit FIFO has 32 entries, twice the threshold.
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

* **Read credits.** A context takes a credit with every granted read or bubble of a frame
  that is sent; the gearbox returns it when it takes the word, and the dispatcher returns the
  credit of a slot that writes no word (the first slot of a d = 1 frame) in the cycle it would
  have written. Words in flight plus
  words in the FIFO never exceed its depth (asserted, ``a_credit_bound``), so the FIFO never
  overflows and the read path needs no back-pressure. The credit round trip (return, request,
  at most ``all_ports - 1`` cycles of waiting, read, ``BM_RD_LAT``, editor (3), dispatcher)
  is at most 18 core cycles on Edge-switch, 19 with a read hold in it, one more for a frame
  the editor delays; four words in it are about 13 bytes per cycle against the 5 bytes per
  cycle a port drains. ``eg_words(CFG)`` is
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
   * - next-hop read (read tag stage 0), edit plan (stage 1, registered into stage 2)
     - inside ``BM_RD_LAT``
     - needs ``BM_RD_LAT`` >= 2 (checked at elaboration)
   * - data to editor output
     - 3
     - ``ita_ped_edit``: stage 1 IP edits, plan select, header snapshot; stage 2 first rotator
       stages, rebuilt header; stage 3 last rotator stages, merge, overlay, output marks
   * - editor output to the egress FIFO write strobe
     - 1
     - ``ita_ped_disp`` register, write strobe to the port's FIFO
   * - **dequeue response to the first word's egress FIFO write strobe**
     - **5 + BM_RD_LAT** (8)
     - frames with d = 0. Budget of the architecture: "descriptor and first cell read" 4
       (dequeue response to the data of the first read: 1 + ``BM_RD_LAT``), "editor and
       shifter" 5 (3 used), "dispatcher" 1
   * - the same, d = 1 (delayed output, `Realigning shifter`_)
     - 8 + the distance of the frame's second read from its first
     - Edge-switch: + 4 (the next-cell loop: 12); Lab-min: + 1 (words of one cell back to
       back: 9)
   * - next-cell loop (read of cell k to read of cell k+1, one port alone)
     - ``BM_RD_LAT`` + 1 (4)
     - pointer arrival known from the read tag pipeline
   * - final read of a frame to the first read of the port's next frame
     - 1 to 5
     - the plan returns 4 cycles after the frame's first grant; a one-word frame waits for
       it (4 cycles after its grant); then one cycle per bubble; then load and request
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
     - write 1; read 3 in an idle slot, at most ``TA_CLAIM_WAIT`` + 4 (20)
     - the read waits for a cycle in which no first read uses the next-hop read port
   * - ``i_rd_hold`` to the cycle without a read on ``o_rd_req``
     - 1
     - no grant in the hold cycle (the request register then loads no read)

With the scheduler and the queue manager, the first word of a frame is written into the
egress FIFO 13 cycles after its enqueue at the queue manager (5 + 8, d = 0; budget 5 + 4 +
5 + 1 = 15); a d = 1 frame adds the distance to its second read (Edge-switch 4, Lab-min 1). The whole path's idle latency is printed by ``make test TB=top`` (run ``idle_latency``).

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
     - 512 x 70 (the largest frame + 16 bytes of growth: 258 beats); CPU port 512 x 70
     - 1 write per core cycle, 1 read per port cycle
   * - drop event queue
     - unit
     - 4 x 14
     - 4 x 14
     - 1 write, 1 read per cycle
   * - read tag pipeline
     - unit
     - (``BM_RD_LAT`` + 1) x the read tag; stages 2 and up also the plan
     - same
     - shift register
   * - next-hop rewrite half (``ita_ram_1r1w``)
     - unit
     - 4,096 x 97 and 4,096 x 70
     - 16 x 97 and 16 x 70
     - 1 read (first word of a routed frame, or table read), 1 write (table write, sweep)
   * - editor state
     - port
     - plan, header snapshot 32 bytes, previous rotated word (64 bytes), slot count, TTL flag
     - plan, header snapshot 32 bytes, previous two rotated words (2 x 16 bytes), slot count,
       TTL flag
     - read and written in the stage that uses it

The Lab-min transmit FIFOs (35,840 bits each) are above 4,096 bits and map to macro tiles
through the RAM wrapper, as do the Edge-switch next-hop RAMs; the Lab-min next-hop RAMs
(1,552 and 1,120 bits) and every other array are below and in flops.

Editor
------

The editor (``ita_ped_edit``) takes the words that BM returns, one per cycle, interleaved
between ports in any order, and hands the edited frame to the dispatcher one word per
cycle, in order per port, at a fixed latency. Everything it keeps between two words of a
frame is kept per port. This section is the byte-level definition of every edit; the
reference model and the editor testbench are written from it.

Conventions. Byte *i* of a frame is the *i*-th byte on the wire (FCS excluded); byte 0 is
bits 7:0 of the first core word (BM stores every frame from byte 0 of its first cell).
Multi-byte fields are most significant byte first. Header offsets are those of the parse
result (``qm_pkt_t.present``, ``qm_pkt_t.off``, :doc:`prs`): the Ethernet header is bytes
0-13 (DA 0-5, SA 6-11, EtherType or first TPID 12-13); a VLAN "header" at ``off.vlan0`` =
14 (``off.vlan1`` = 18) is the tag's TCI and the EtherType after it; so a *tag* in this
chapter is the four bytes TPID and TCI at 12 + 4 *i*. ``nt_in`` = number of input tags
(``present[HDR_VLAN0]`` + ``present[HDR_VLAN1]``), the input EtherType after the tags at
``ET_in`` = 12 + 4 ``nt_in``, MPLS labels at ``off.mpls0`` = 14 + 4 ``nt_in`` and
``off.mpls1``, the IP header at ``off.l3``. The editor reads the frame's bytes 0-31 (the
*header snapshot*): every input field it uses lies there.

Which frames are edited
~~~~~~~~~~~~~~~~~~~~~~~

* A frame to the **CPU port** is never edited: it leaves as stored, behind the trap header
  (see `Function`_). ``rewrite_t`` is not consulted for it.
* A frame of a disabled port (``discard``) is not edited and not written.
* A frame known bad (see `Function`_: its cell count is not that of its length) is not
  edited: it leaves as stored, by its length, with the abort on its last beat, and takes no
  bubble slot; its transmit event counts its stored length.
* Every other frame (unicast, each multicast copy, a mirror copy) is edited by its own
  descriptor's ``rewrite_t`` (``qm_pkt_t.rw``; the resolver fills it for a unicast frame,
  the replicator for each copy from its replication-list entry) and, when ``rw.routed`` = 1,
  by the rewrite half of next hop ``rw.nhop`` (`Next-hop rewrite half`_). A bridged frame
  (``routed`` = 0) gets VLAN edits only: MAC addresses, MPLS labels, TTL and checksum stay.
* A frame whose descriptor asks for nothing (``vlan_op`` and ``vlan1_op`` = ``VOP_NONE``,
  ``routed`` = 0) leaves byte for byte unchanged.

Output frame layout
~~~~~~~~~~~~~~~~~~~

The output frame is the concatenation, in this order, of:

.. code-block:: text

   DA' (6) | SA' (6) | tag list (0..4 tags, 4 bytes each) | ET' (2)
         | pushed labels (0..2, 4 bytes each) | swapped label (0 or 1, 4 bytes)
         | tail: input bytes from P_in to the end, with the IP edits below

``P_in`` = 14 + 4 ``nt_in`` + 4 (when the MPLS operation is a swap or a pop that applies,
below: the input's top label is consumed), else 14 + 4 ``nt_in``. ``P_out`` = 14 + 4
``nt_out`` + 4 ``n_lbl_out`` is the length of the rebuilt part (``nt_out`` tags,
``n_lbl_out`` pushed plus swapped labels). The **length change** is ``delta`` = ``P_out`` -
``P_in``; the output length is ``len + delta``. Every part of the definition below is a
function of the input frame and its descriptor only; the order in which they are listed
does not change the result.

MAC addresses (routed frames)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``routed`` = 1: DA' = the next hop's ``dmac``; SA' = the router MAC (``i_router_mac``,
  the control unit's ``ROUTER_MAC`` register) when the next hop's ``smac_router`` = 1, else
  the next hop's ``smac``.
* ``routed`` = 0: DA' = input bytes 0-5, SA' = input bytes 6-11.

VLAN tags
~~~~~~~~~

Input tags: T0 = bytes 12-15 (present when ``HDR_VLAN0``), T1 = bytes 16-19 (present when
``HDR_VLAN1``). The outer operation ``op0`` and its VID ``vid0``:

* ``routed`` = 1 and the next hop's ``evid_en`` = 1 (the egress VLAN of a routed frame is
  the next hop's): with T0 present, ``op0`` = ``VOP_POP`` when ``evid_untag`` = 1, else
  ``VOP_REWRITE``; without T0, ``op0`` = ``VOP_NONE`` when ``evid_untag`` = 1, else
  ``VOP_PUSH``; ``vid0`` = the next hop's ``evid``.
* Otherwise ``op0`` = ``rw.vlan_op`` and ``vid0`` = ``rw.vlan_vid``.

The inner operation ``op1`` = ``rw.vlan1_op`` with ``vid1`` = ``rw.vlan1_vid``. A rewrite
or pop of a tag that the frame does not have does nothing (``VOP_POP`` or ``VOP_REWRITE``
of T0 without ``HDR_VLAN0``, of T1 without ``HDR_VLAN1``).

* T0' = T0 with its VID (TCI bits 11:0) replaced by ``vid0`` when ``op0`` =
  ``VOP_REWRITE``; TPID, PCP and DEI are kept. T0 is removed when ``op0`` = ``VOP_POP``.
* T1' = T1 with its VID replaced by ``vid1`` when ``op1`` = ``VOP_REWRITE``; removed when
  ``op1`` = ``VOP_POP``.
* N0 (``op0`` = ``VOP_PUSH``): TPID 0x88A8 when the output has two or more tags, else
  0x8100; PCP = ``rw.vlan_pcp``; DEI 0; VID ``vid0``.
* N1 (``op1`` = ``VOP_PUSH``): TPID 0x8100; PCP = ``rw.vlan_pcp``; DEI 0; VID ``vid1``.
* Tag list, outer first: with ``op0`` = ``VOP_PUSH``: N0, N1, T0', T1' (each where it
  exists); otherwise: T0', N1, T1'. So two pushes put two new tags in front; an inner push
  alone puts the new tag right behind the outer tag (or first, on an untagged frame).
  ``nt_out`` is 0 to 4.

Examples: untagged, ``op0`` push: one 0x8100 tag. One tag, ``op0`` pop: untagged.
Untagged, both pushes: 0x88A8 tag (``vid0``) then 0x8100 tag (``vid1``). One tag, ``op0``
rewrite: same tag with ``vid0``. Two tags, ``op1`` pop: outer tag only.

EtherType and MPLS (routed frames)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``routed`` = 0 there is no MPLS operation; ET' = the input's EtherType (bytes
``ET_in``, ``ET_in`` + 1). With ``routed`` = 1 the next hop's ``mpls_op`` (``mpls_op_e``)
applies. ``has_m`` = ``HDR_MPLS0``, ``bottom`` = not ``HDR_MPLS1`` (the top label is the
last one), ``ip`` = ``HDR_IPV4`` or ``HDR_IPV6``. The top label is the four bytes at
``off.mpls0``: label (20 bits), TC (3), S (1), TTL (8). ``dec(x)`` = x - 1, and 0 for x = 0.

* ``MOP_NONE``, or an operation that does not apply: nothing; ET' = input EtherType.
* ``MOP_PUSH`` (always applies): one label (``push2`` = 0) or two (``push2`` = 1) are
  pushed. Pushed label 0 (outermost) carries ``label0``, pushed label 1 carries ``label1``.
  TC of each pushed label: ``tc`` when ``tc_set`` = 1, else the top label's TC (``has_m``)
  or 0. TTL of each pushed label: ``ttl`` when ``ttl_set`` = 1, else ``dec`` of the top
  label's TTL (``has_m``), else ``dec`` of the IP TTL or hop limit (``ip``, the value the IP
  header gets below), else 255. S bit: 0, except on the innermost pushed label of a frame
  without ``has_m``, which gets 1. On a frame with ``has_m`` the labels go in front of the
  input's top label (which stays, in the tail) and ET' = the input EtherType; without
  ``has_m`` they go behind the EtherType and ET' = 0x8847.
* ``MOP_SWAP`` (applies with ``has_m``): the top label is replaced by label ``label0``, TC
  ``tc`` when ``tc_set`` = 1 else the old TC, the old S bit, TTL ``dec`` (old TTL).
  ET' = input EtherType.
* ``MOP_POP`` (applies with ``has_m`` and, when ``bottom``, ``ip``): the top label is
  removed. ET' = 0x0800 (``HDR_IPV4``) or 0x86DD (``HDR_IPV6``) when it was the bottom
  label, else the input EtherType. A pop of a bottom label with no IP header recognized
  behind it does nothing (the payload's EtherType is not known).

IP edits (routed frames)
~~~~~~~~~~~~~~~~~~~~~~~~

Applied when ``routed`` = 1, ``ip`` and the IP header is the frame's network header on
egress: no ``has_m``, or ``MOP_POP`` of the bottom label. (A labelled frame that keeps its
labels gets its MPLS TTL edits only.)

* IPv4: TTL at ``off.l3`` + 8 becomes ``dec`` (TTL). When the TTL was not 0, the header
  checksum at ``off.l3`` + 10 is updated incrementally by RFC 1624 ("Computation of the
  Internet Checksum via Incremental Update", equation 3): HC' = ~(~HC + ~m + m'), one's
  complement sums, with m the 16-bit word TTL:protocol before and m' after; since m' = m -
  0x0100, ~m + m' = 0xFEFF, so HC' = ~(~HC +' 0xFEFF) (+' with end-around carry). The
  checksum is never recomputed from the header. With TTL 0 nothing changes (the resolver
  traps or drops a routed frame with TTL at or below 1, so it does not occur).
* IPv6: hop limit at ``off.l3`` + 7 becomes ``dec`` (hop limit).

The IP fields are in the tail; they move with it.

Length change range and what limits it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``delta`` = 4 (``nt_out`` - ``nt_in``) + 4 (pushed labels) - 4 (popped label), from -12
(two tag pops and a label pop) to +16 (two tag pushes and two label pushes), always a
multiple of 4: the range of the architecture chapter ("Units and the path of a packet").
The output is ``len`` + ``delta`` bytes, from 48 (a 60-byte frame with the largest
shrink; the egress MAC pads a frame below 60 bytes, the editor does not) to the largest
frame + 16. The rebuilt part is at most ``P_out`` = 14 + 16 + 8 = 38 bytes; its input
fields lie in bytes 0-31.

Per-frame edit plan
~~~~~~~~~~~~~~~~~~~

All of the above is decided per frame from the descriptor and the next hop's rewrite half,
without the frame's bytes: ``nt_out``, the tag list order, ``delta``, ``P_in``, ``P_out``,
the MPLS case and the IP case (``ita_ped_pkg::ped_plan_t``, computed by
``ita_ped_pkg::edit_plan()``). Field values that come from the frame (T0, T1, input
EtherType, top label, IP TTL) are taken from the header snapshot when the rebuilt part is
formed.

Realigning shifter
~~~~~~~~~~~~~~~~~~

The tail moves by ``delta`` bytes. Write CB for the core word's bytes (64 Edge-switch, 16
Lab-min), N = ceil(``len`` / CB) input words, M = ceil((``len`` + ``delta``) / CB) output
words. With ``delta`` = q CB + r, 0 <= r < CB (r = CB for ``delta`` = CB, i.e. +16 on
Lab-min), output word k holds, at byte positions j < r, byte j of input word k - q - 1
rotated, and at j >= r byte j of input word k - q rotated, where "rotated" is the word
rotated towards higher byte positions by r bytes (r mod CB).

* **Rotator.** A rotation by r in units of 4 bytes, in log2(CB / 4) stages of 2-to-1
  multiplexers (4, 8, 16, 32 bytes on Edge-switch; 4 and 8 on Lab-min): no stage has more
  than two inputs per byte. The stages are split over two pipeline stages on Edge-switch.
  A rotation is a function of one word, so words of different ports follow each other
  through it without state.
* **Merge.** Per port the last one (Edge-switch) or two (Lab-min) rotated words are kept.
  The output word takes bytes j < r (4-byte units) from the earlier and j >= r from the
  later of its two input words.
* **Header overlay.** Output bytes below ``P_out`` are the rebuilt part (above).
* **Delay.** A slot of the frame is one input word or one *bubble* (below). Slot s emits
  output word k = s - d. d = 0: each word is emitted with its own slot. d = 1: each output
  word is emitted one slot later, when the next input word is there. d = 1 on Edge-switch
  for a frame of two or more words that shrinks (an output word then needs bytes of the next
  input word); on Lab-min for every edited frame (its rebuilt part spans three words and
  needs input bytes 16-31 before the first output word). Otherwise d = 0.
* **Slots.** A frame takes S = M + d slots: its N reads and B = M + d - N bubbles (0 to 1
  on Edge-switch, 0 to 2 on Lab-min). A bubble is a slot that the read context wins in the
  read round robin like a read, with an egress FIFO credit, that sends no read to BM; it
  carries the port through the read tag pipeline so that the editor emits the output word
  that a growth (or the delay) pushed past the last input word. The first slot of a d = 1
  frame emits nothing; its credit goes back at once.
* **Length.** The output word k = M - 1 is the frame's last, with (``len`` + ``delta`` -
  1) mod CB as its last byte; the dispatcher, the gearbox and ``o_evt_tx`` use the edited
  length.

The read context learns B from the editor's plan (computed in the read tag pipeline, see
`Pipeline and latency`_): after the frame's final read it waits for the plan, issues its
bubbles, and only then loads the next descriptor.

Next-hop rewrite half
~~~~~~~~~~~~~~~~~~~~~

``TBL_PED_NHOP`` holds ``CFG.NHOPS`` entries (Edge-switch 4,096, Lab-min 16), indexed by
the next hop as the resolver's forwarding half ``TBL_RSV_NHOP`` (``rw.nhop``). Each entry
has two halves, each one table-access word: index = next hop x 2 + half. Bits not listed
read as 0 and are ignored on write.

.. list-table::
   :header-rows: 1

   * - half
     - bits
     - field
     - meaning
   * - 0
     - 47:0
     - ``dmac``
     - destination MAC of a routed frame
   * - 0
     - 95:48
     - ``smac``
     - source MAC of a routed frame (when ``smac_router`` = 0)
   * - 0
     - 96
     - ``smac_router``
     - 1: the source MAC is the router MAC (``ROUTER_MAC`` register)
   * - 1
     - 19:0
     - ``label0``
     - label of a swap; outermost pushed label
   * - 1
     - 39:20
     - ``label1``
     - second pushed label (``push2`` = 1)
   * - 1
     - 41:40
     - ``mpls_op``
     - ``mpls_op_e``: 0 none, 1 push, 2 pop, 3 swap
   * - 1
     - 42
     - ``push2``
     - push two labels
   * - 1
     - 45:43
     - ``tc``
     - TC of pushed or swapped labels (when ``tc_set``)
   * - 1
     - 46
     - ``tc_set``
     - 1: TC = ``tc``; 0: copied (see `EtherType and MPLS (routed frames)`_)
   * - 1
     - 54:47
     - ``ttl``
     - TTL of pushed labels (when ``ttl_set``)
   * - 1
     - 55
     - ``ttl_set``
     - 1: pushed TTL = ``ttl``; 0: copied and decremented
   * - 1
     - 67:56
     - ``evid``
     - egress VID of a routed frame (when ``evid_en``)
   * - 1
     - 68
     - ``evid_en``
     - 1: the outer tag of a routed frame is decided by ``evid`` / ``evid_untag``
   * - 1
     - 69
     - ``evid_untag``
     - with ``evid_en``: the routed frame leaves without an outer tag

The two halves are two RAMs (``ita_ram_1r1w``, 97 and 70 bits wide), read together by the
editor, written separately. The egress VID is here because the resolver's forwarding half
carries port and action; a resolver that decides the egress tag itself leaves ``evid_en`` at
0 and sets ``rw.vlan_op`` / ``rw.vlan_vid`` for the routed frame. An entry's halves are
written one after the other: a frame between the two writes may see one half old and one
new (software repoints ``rw.nhop`` through the forwarding half for an atomic change).

Table access. A write goes to the write port of its half at once (the editor never
writes); the response follows 1 cycle after the request. A read takes the read port of its
half in a cycle in which no frame's first word needs it, and is answered 2 cycles after
that cycle. After ``TA_CLAIM_WAIT`` (16) cycles of waiting, the read claims: for one
cycle the read round robin grants no frame's first read (reads inside a frame go on, so a
started frame loses nothing and the rate rule is not touched), and the next cycle's next-hop
read port is the access's. An index at or above 2 x ``NHOPS`` is answered with ``err`` = 1.
After the core reset a sweep writes zero to every entry (``NHOPS`` cycles); ``o_init_done``
rises at its end.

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

``TBL_PED_NHOP`` (0x80): see `Next-hop rewrite half`_. Other table ids: no response
(``o_ta_rsp`` = 0). The unit has no registers of its own; the transmit enables come from
``PORT_CTRL(p).TX_EN`` and the router MAC from ``ROUTER_MAC`` of the control unit
(:doc:`registers`).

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
The next-hop table: a table read waits at most its claim time and two cycles
(``a_ta_read_bound``), one access at a time (``a_ta_one``); a bubble sends no read (in
``a_rsp_aligned``); claim cycles count like holds in ``a_rd_wait_bound``. Elaboration:
``BM_RD_LAT`` of 2 to 8, ``NHOPS`` a power of two. ``ita_ped_rdctx`` also: the plan comes
once per walk of a sent frame (``a_plan_in_walk``), no read left in the bubble tail.
``ita_ped_edit``: slot port in range, the merge never needs a word the configuration does
not keep (``a_msel_prev2``), slot credits one-hot and never with a written word, no bubble
as a first slot. ``ita_ped_eport``: no credit taken with none left.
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

With the editor (this revision):

* Lint of the whole design, both tops: ``verilator --lint-only -Wall`` and ``slang``: no
  finding in this unit's files; ``verible-verilog-format --verify`` on them: clean.
* A private smoke bench of the designer (not in the repository, not a make target): the
  editor module alone against an independent implementation of this chapter's rules in a
  short script, random frames of 60 bytes to 600 (Lab-min) and 1,200 (Edge-switch) with 0 to
  2 tags, 0 to 2 labels, IPv4, IPv6 or neither, random VLAN, routing and next-hop settings
  (length changes -12 to +16 all hit), ports interleaved at random with idle cycles: 1,500
  frames per configuration (Edge-switch also 1,200 frames of 60 to 300 bytes), every output
  byte, length and slot count as expected.
* A second private smoke bench (likewise not in the repository): the whole unit with a
  behavioural buffer manager (3-cycle read), the scheduler's descriptor credits, the
  next-hop entries written (and some read back) by table access before each batch of frames,
  a quarter of the frames multicast, MAC sinks always ready, the same expected frames: Lab-min
  800 frames (60 to 2,048 bytes), Edge-switch 500 frames (60 to 1,200 bytes), every frame and
  every read-back as expected, the assertions on. It found that a one-word frame whose only
  read is granted in its load cycle left its context before its plan came back (fixed: the
  load cycle does not see the previous frame's plan, and the read counters are cleared at the
  final read). Not in it: CPU port, read holds, back-pressure, pause, resets, table reads
  under traffic.
* ``make test TB=top CFG=lab``: the ten runs registered when it started (``model_parse``,
  ``random_unicast``, ``reset_traffic``, ``buffer_exhaust``, ``idle_latency``,
  ``table_writes``, ``interrupts``, ``reset_domains``, ``driver``, ``routed``) pass.
  ``idle_latency`` printed, last ingress word to the first egress FIFO write: bridged 64 B 35
  cycles, 1,500 B 19; routed and edited (MAC rewrite, tag push, TTL and checksum) 64 B 36,
  1,500 B 20 (Lab-min; target 40).
* ``make test TB=top CFG=edge``, run ``idle_latency``: bridged 64 B 36 cycles, 1,500 B 19;
  routed and edited 64 B 36, 1,500 B 19 (target 40), scoreboard clean; the run is marked
  failed by one assertion of the prefix engine's level RAM in the first cycle (not this
  unit).
* ``make elab``: both configurations clean.
* Not run yet: the editor testbench (written from this chapter by another engineer), the
  dispatcher testbench ``TB=ped`` with the editor (it expects ``TBL_PED_NHOP`` to answer with
  an error and draws random rewrite instructions, so it needs the changes listed in the
  report), synthesis and timing, coverage.

Earlier revisions (the dispatcher path before the editor; not repeated since):


With the read hold:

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

* The transmit event of a frame cut by a port clock reset (see `Known limitations`_).
* The egress FIFOs of the dispatcher are flop FIFOs (``ita_sync_fifo``); they are not behind
  the RAM wrappers.

Known limitations
-----------------

* A frame that grows past a core-word boundary, and on Edge-switch a frame of two or more
  words that shrinks (d = 1), takes one slot more than its reads (Lab-min: up to two): with
  all eight Edge-switch ports at line rate, frames of 129 to 256 bytes that all take a bubble
  need more than one slot per cycle. 64-byte frames that keep their length or shrink, and
  bridged frames without edits, take no bubble.
* The edited frame is not padded: a 60-byte frame that shrinks leaves shorter than 60 bytes
  (the MAC pads it).
* Lab-min cannot carry all four ports at line rate (core 80 Gb/s); its transmit FIFOs are
  store-and-forward, which adds a frame's transmission time before the first beat reaches the
  MAC (the measurement point of the idle latency, the egress FIFO write, is before it).
* A frame interrupted by a port clock reset is counted as transmitted: the transmit event is
  formed at the dispatcher, before the crossing. Counting it as aborted needs the event formed
  on the transmit side and a counter or drop code for it (not built).
* A descriptor longer than the configuration's largest frame would never commit in a
  store-and-forward transmit FIFO and stall its port. BM never issues one (it counts the
  length from the words, and the aggregator truncates at the port maximum); the read context
  asserts it (``a_len_max``).
* The transmit and trap crossings rely on the minimum reset length of the integration
  chapter (two cycles of the slowest clock): a shorter core reset with the slow ``ctrl_clk``
  read side of the trap stream could leave the crossing FIFO's pointers out of step.
