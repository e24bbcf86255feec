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
read tag pipeline, next-hop table and its table access on the common front end
``ita_ta_front``), ``ita_ped_side.sv`` (side RAM of
the descriptors), ``ita_ped_txev.sv`` (transmit
event merge, drop event queue, transmit trace table and record), ``ita_ped_rdctx.sv``
(read context of one port), ``ita_ped_edit.sv`` (editor: IP edits, plan RAM, header
snapshot, rotator, merge, rebuilt header), ``ita_ped_hdr.sv`` (rebuilt part of the
header), ``ita_ped_disp.sv``
(dispatcher), ``ita_ped_eport.sv`` (egress path of one port and its transmit records),
``ita_ped_nh_ram.sv`` (one half of the next-hop table), ``ita_ped_gearbox.sv`` (core
width to 64 bits, trap header insertion), ``ita_ped_tx.sv`` (transmit side in the port
clock, transmit record).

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
  Each descriptor moved into the context frees a slot: ``o_credit_ret[p]`` pulses. The
  context keeps the fields of the walk (head cell, cell count, length, multicast flag),
  whether the frame is routed and its next hop, and the trace fields, in the configuration's
  bits (``ita_ped_pkg::desc_trim``); the side fields (a MAC port's VLAN operations, headers
  present and network header offset; the CPU port's trap header fields) are written into the
  side RAM at the port's next entry as the response arrives, read with the frame's first
  read in read tag stage 0 and joined to its descriptor in stage 1 (see `Storage`_).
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
* **Events.** Frames are counted where they leave: at the transmit side, from the transmit
  record of each frame (see `Transmit records`_). ``o_evt_tx`` per frame sent whole: ``idx``
  = port (the CPU port is ``NPORTS``), ``bytes`` = bytes the MAC took (the edited frame
  length, ``len`` + ``delta``; on the CPU port the stored length plus the 16 header bytes). A
  frame that leaves with the abort (known bad) is counted as the drop ``DROP_TX_ABORT_BAD``
  with the bytes the MAC took, and a frame cut or flushed by a reset of its port clock as
  ``DROP_TX_ABORT_RESET`` with 0 bytes, both on ``o_evt_drop``; none of them is in
  ``o_evt_tx``. ``o_irq_underrun``: one-cycle pulse on a transmit underrun, which the rate
  rule excludes (asserted).
* **Trace taps.** ``o_trc_edit`` and ``o_trc_tx``: one record each per traced frame (see
  `Trace records`_).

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
   * - ``i_ts``
     - in
     - ``ts_t``
     - timestamp in core cycles (CTL), for the transmit trace record
   * - ``o_evt_tx``
     - out
     - ``cnt_evt_t``
     - frame sent whole (counted from its transmit record)
   * - ``o_evt_drop``, ``i_evt_drop_busy``
     - out / in
     - ``cnt_evt_t``, 1
     - ``DROP_TX_DISABLED``, ``DROP_TX_ABORT_BAD`` and ``DROP_TX_ABORT_RESET`` events, held
       while busy (merged into ``drop_core`` by BM)
   * - ``o_irq_underrun``
     - out
     - 1
     - interrupt event ``IRQ_PED_UNDERRUN`` (pulse)
   * - ``o_trc_edit``, ``o_trc_tx``
     - out
     - ``trc_tap_t``
     - packet-trace taps of the editor (``trc_edit_t``) and of the transmit side
       (``trc_tx_t``, ``last`` = 1); the top connects them to ``trc[TRC_EDIT]`` and
       ``trc[TRC_TX]``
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
     - 16 words of 128 bits (4 cells, ``EG_RAM_WORDS``)
     - taken at the read grant, returned when the gearbox writes the word's last beat
   * - transmit FIFO
     - 32 beats (2 x ``CT_START_BEATS``)
     - 512 beats (the largest frame and 16 bytes of growth need 258); CPU port 512
     - the gearbox writes while not full

* **Read credits.** A context takes a credit with every granted read or bubble of a frame
  that is sent; the gearbox returns it when it writes the word's last beat (the word leaves
  the FIFO then), and the dispatcher returns the
  credit of a slot that writes no word (the first slot of a d = 1 frame) in the cycle it would
  have written. Words in flight plus
  words in the FIFO never exceed its depth (asserted, ``a_credit_bound``), so the FIFO never
  overflows and the read path needs no back-pressure. The credit round trip (return, request,
  at most ``all_ports - 1`` cycles of waiting, read, ``BM_RD_LAT``, editor (3), dispatcher,
  and the word's beats before its last: 7 on Edge-switch, 1 on Lab-min) is at most 25 core
  cycles on Edge-switch, 26 with a read hold in it, one more for a frame the editor delays;
  four words in it are about 10 bytes per cycle against the 5 bytes per cycle a port
  drains. ``eg_words(CFG)`` is two cells, at least four words; where a cell
  has four or more words (Lab-min) it is ``EG_RAM_WORDS`` = 16 words (four cells), so that
  the FIFO is a RAM array (the common ``ita_ram_fifo`` with ``HEAD_RAM`` = 1, on
  ``ita_ram_1r1w``) of a depth that the RAM
  wrapper maps into register-file tiles, instead of eight words of flops and their read
  multiplexer; the larger credit count only adds slack to the round trip (the RAM FIFO's
  one cycle more from write to head included).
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
   * - next-hop and side RAM reads (read tag stage 0), edit plan (stage 1, written into the
       editor's plan RAM; its IP field positions and bubbles registered into stage 2)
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
       it (4 cycles after its grant); then one cycle per bubble; then load and request. A
       discarded frame has no plan and no bubbles: 1
   * - egress FIFO write to first beat into the transmit FIFO
     - 1 (Edge-switch), 2 (Lab-min)
     - FIFO head, from which the gearbox selects the beat: first-word fall-through of the
       flop FIFO (Edge-switch); on Lab-min the read register of the FIFO's RAM
       (``ita_ram_fifo``, ``HEAD_RAM`` = 1), which reads a word in the cycle after its
       write; 1 beat per cycle
       after, a popped word's successor in the next cycle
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
   * - last beat of a frame taken by the MAC to ``o_evt_tx`` (or its drop event queued)
     - 1 port cycle + 4 to 5 core cycles + the merge's wait
     - record register, ``ita_async_fifo`` (3 to 4 core cycles to the head), round robin
       over the ports (at most ``all_ports`` - 1 cycles, and for an abort the drop queue's
       room), register
   * - last output word of a traced frame to ``o_trc_edit``
     - 1 after the editor's stage B
     - registered beside stage C
   * - its transmit event to ``o_trc_tx``
     - 1
     - registered with ``o_evt_tx``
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

Timing paths. The side RAM and the next-hop RAM are read in read tag stage 0; their words
(register-file tile outputs) feed the edit plan in stage 1, which goes into the write port
of the editor's plan RAM. The longest is the load-cycle request: the queue manager's
response register,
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
``ita_async_fifo``, and so is the transmit record crossing's; the Lab-min core-side egress
FIFO is ``ita_ram_fifo`` with ``HEAD_RAM`` = 1, a ``ita_ram_1r1w`` of 16 words whose read
register is the FIFO head (the gearbox selects its beats from it; no output buffer of
flops); the others are flop FIFOs (``ita_sync_fifo``).

.. list-table::
   :header-rows: 1

   * - storage
     - per
     - Edge-switch
     - Lab-min
     - access
   * - descriptor FIFO
     - port
     - 2 x ``ped_desc_t`` (174 bits: the fields of ``qm_pkt_t``, 267 bits, that the unit
       uses, and the side RAM entry), of which a context keeps the walk, routing and trace
       fields and the side RAM entry (``desc_trim``): head cell, cell count and length in
       the configuration's bits (``ptr_bits()`` = 14, ``ncell_bits()`` = 10,
       ``len_bits()`` = 14), next hop 12 bits; the other bits are zero, and synthesis
       removes their flops
     - likewise, with ``ptr_bits()`` = 8, ``ncell_bits()`` = 7, ``len_bits()`` = 12 and a
       next hop of 4 bits
     - 1 write, 1 read per cycle
   * - side RAM (``ita_ped_side``; ``SIDE_W`` = 51 bits: a MAC port's VLAN operations and VIDs, headers
       present, network header offset; or the CPU port's ingress port, trap and drop
       reasons, ingress timestamp), at {port, entry}, 8 entries per port
     - unit
     - 128 x 51 (RAM)
     - 64 x 51 (RAM)
     - 1 write per dequeue response, 1 read per frame (its first read)
   * - core-side egress FIFO
     - port
     - 4 x 521 (word + 9-bit control), flops
     - 16 x 137 (RAM array, its read register the head)
     - 1 write, 1 read per cycle
   * - trap header FIFO (``hdr_slots()``)
     - CPU port
     - 4 x 128
     - 4 x 128
     - 1 write, 1 read per frame
   * - transmit record crossing (``ita_async_fifo``)
     - port
     - 4 x 15 (``ped_tx_rec_t``)
     - 4 x 15
     - 1 write per frame (port clock), 1 read per cycle (core_clk)
   * - transmit trace table (``trc_seq_depth()`` entries per port)
     - unit
     - 9 x 32 x 17 (trace flag, trace id; RAM)
     - 5 x 128 x 17 (RAM)
     - 1 write per frame (its first word), 1 read per transmit event
   * - transmit FIFO (dual clock)
     - port
     - 32 x 70 (``ped_beat_t``)
     - 512 x 70 (the largest frame + 16 bytes of growth: 258 beats); CPU port 512 x 70
     - 1 write per core cycle, 1 read per port cycle
   * - drop event queue
     - unit
     - 4 x 20 (reason, bytes)
     - 4 x 20
     - 1 write, 1 read per cycle
   * - read tag pipeline
     - unit
     - (``BM_RD_LAT`` + 1) x the read tag; stages 2 and up also the plan's IP field
       positions and bubble count (``ped_plan_ip_t``, 13 bits)
     - same
     - shift register
   * - next-hop rewrite half (``ita_ped_nh_ram``)
     - unit
     - 4,096 x 97 and 4,096 x 70 (one ``ita_ram_1r1w`` each)
     - 16 x 97 and 16 x 70, each split at the 46-bit register-file tile width: 16 x 92 and
       16 x 5, 16 x 46 and 16 x 24 (two ``ita_ram_1r1w`` each)
     - 1 read (first word of a routed frame, or table read), 1 write (table write, sweep)
   * - editor plan RAM (``ped_plan_t``), at {port, entry}, ``plan_frames()`` = 4 entries per
       port
     - unit
     - 64 x 274 (RAM)
     - 32 x 274 (RAM)
     - 1 write per frame (read tag stage 1), 1 read per slot (editor input)
   * - editor header snapshot, at {port, entry}
     - unit
     - 64 x 256 (RAM)
     - 2 x 32 x 128 (one RAM per input word of the snapshot)
     - 1 write per frame and part (its slot), 1 read per slot (editor input)
   * - editor previous-word RAM, at {port, entry}
     - unit
     - 64 x 512 (previous rotated word; RAM) and a 512-bit forwarding register
     - 32 x 256 (previous two rotated words; RAM) and a 256-bit forwarding register
     - 1 read per slot (stage B), 1 write per slot (stage C)
   * - editor state per port
     - port
     - IP field positions (``ped_plan_ip_t``), slot count, TTL flag and TTL written
     - same
     - read and written in the stage that uses it

The Lab-min transmit FIFOs (35,840 bits each) are above 4,096 bits and map to macro tiles
through the RAM wrapper, as do the Edge-switch next-hop RAMs and the editor's plan and
previous-word RAMs of both configurations (and the Edge-switch header snapshot). The Lab-min
egress FIFO RAMs (16 x 137, 2,192 bits) have the 16 words at which the synthesis RAM map
considers register-file tiles, and take them where the map finds the tiles smaller than
flops (three 32 x 46 tiles against 2,192 flops: it does), as do the Lab-min snapshot RAMs
(32 x 128: three tiles each); the Lab-min next-hop RAMs (16 x 97 and 16 x 70) have 16 words
too but stay in flops by the same rule (their tiles are not small enough), as does every
array below 16 words.

The side RAM gives each dequeued descriptor the port's next of 8 entries in turn; a port's
descriptors from their dequeue response to their first read are at most the two in its
descriptor FIFO (the scheduler's credits) and the frame its context walks, so an entry is
read before it is written again (asserted, ``a_side_free`` and ``a_side_live``); 8 entries
per port leave room beyond those three (a first read's entry is read in read tag stage 0,
up to two cycles after its grant). The array is one register-file tile (64 x 64 on Lab-min,
128 x 64 on Edge-switch).

The editor keeps a frame's plan, snapshot and previous words at the frame's entry
{port, entry} rather than per port: the sent frames of a port take ``plan_frames()`` entries
in turn (``ped_word_t.pidx``, counted by the read context), so a frame's entry is not
written again before its last slot has read it (``ita_ped_pkg``, ``plan_frames()``: each
frame takes one grant or more, and frame f + E is written at least two cycles after its
first grant, E or more cycles after frame f's last grant, whose read is ``BM_RD_LAT`` + 1
cycles after that grant; with E >= ``BM_RD_LAT`` the write comes later; asserted,
``a_plan_free`` and ``a_plan_live``). The entries per port are four for ``BM_RD_LAT`` = 3:
the entries are the rows of the register-file tiles that per-port arrays of five or nine
words would leave below the RAM map's depth, so the arrays become tiles instead of flops and
their per-port read multiplexers.

Editor
------

The editor (``ita_ped_edit``) takes the words that BM returns, one per cycle, interleaved
between ports in any order, and hands the edited frame to the dispatcher one word per
cycle, in order per port, at a fixed latency. Everything it keeps between two words of a
frame is kept per port or at the frame's entry of its port (see `Storage`_). This section
is the byte-level definition of every edit; the reference model and the editor testbench
are written from it.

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
  bubble slot; it is counted as aborted (``DROP_TX_ABORT_BAD``, with the bytes the MAC
  took), not in ``o_evt_tx``.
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
* **Merge.** For each frame the last one (Edge-switch) or two (Lab-min) rotated words are
  kept (the previous-word RAM, see `Storage`_). The output word takes bytes j < r (4-byte
  units) from the earlier and j >= r from the later of its two input words. A frame's first
  slot has no earlier word of its own; the bytes it would take from one lie below
  ``P_out`` (``delta`` < ``P_out``, since ``P_in`` >= 14) and are overlaid by the header.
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

The two halves are two RAMs (``ita_ped_nh_ram``, 97 and 70 bits wide), read together by the
editor, written separately. A table of at most 4,096 bits (Lab-min) is split inside
``ita_ped_nh_ram`` at a multiple of 46 bits (``NH_LANE_W``, the width of the platform's
narrowest register-file tile) into two ``ita_ram_1r1w`` with the same address: the lane part
has the shape that the synthesis RAM map puts into register-file tiles (it does for 16 x 92
and 16 x 46), the rest stays in flops; in simulation it is one RAM. The egress VID is here
because the resolver's forwarding half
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
word, and with a first word the frame's trace flag and trace id (for the transmit trace
table, `Trace records`_). Discarded words are not written. The dispatcher counts nothing:
frames are counted at the transmit side.

Egress path
-----------

``ita_ped_eport`` per port:

* ``ita_ped_gearbox`` writes one beat per cycle into the transmit FIFO while it is not
  full, selecting it from the core-side FIFO's head (first-word fall-through, stable until
  popped; no copy of the word is held), and pops the word with its last beat, so the next
  word's first beat follows in the next cycle (no bubble). On the CPU port a frame's first
  word starts with the two header beats, taken from the header FIFO's head, which is popped
  with the second.
  Beat: first-beat mark, last mark, abort (``bad`` on the last beat), bytes in the beat minus
  one, 64 data bits. Commit: with every beat from the ``CT_START_BEATS``-th beat of the frame
  on and with the last beat (cut-through), or with the last beat only (store-and-forward).
* ``ita_async_fifo`` in packet mode (commit; rewind unused).
* ``ita_ped_tx`` in the port clock reads beats into a two-entry output slice (which holds
  each beat's byte count; ``tkeep`` is decoded from it after the slice) and drives the
  AXI4-Stream signals from it; it holds a frame's first beat while pause is high. It forms
  the frame's transmit record (below).

Transmit records
----------------

Every frame whose first beat the gearbox writes into the transmit FIFO gets exactly one
transmit event, in the order of the frames on the port:

* **Record.** ``ita_ped_tx`` counts the bytes the MAC takes (``tkeep``) and, in the port
  cycle after the handshake of a frame's last beat (``tvalid``, ``tready``, ``tlast``),
  writes ``ped_tx_rec_t`` (abort mark = ``tuser`` of that beat, bytes) into the port's record
  crossing, an ``ita_async_fifo`` of four entries into core_clk. The abort beat of a core
  reset carries a mark that it makes no record (the core side restarts with its counters);
  every other last beat makes one. The
  crossing never overflows: the core side takes one record per cycle within a few cycles,
  while a frame takes at least six port cycles (asserted, ``a_rec_no_overflow``).
* **Outstanding and owed.** In core_clk ``ita_ped_eport`` counts the frames outstanding:
  first beats written into the transmit FIFO whose record has not come back. The port's
  reset is seen in core_clk through an ``ita_reset_sync`` and a two-flop synchronizer
  (``port_up``, two or three core cycles after the reset asserts): the reset synchronizer's
  output asserts without a clock, and the counts, the record path and the events must all
  take the reset at the same edge. The transmit FIFO's write side takes its reset from
  ``port_up`` and from its own synchronizer of the port's reset, which asserts at once and
  releases at least one cycle before ``port_up`` rises, so the write side leaves reset
  exactly when ``port_up`` rises. While ``port_up`` is low, every outstanding frame becomes
  *owed* (it was cut on the stream, or flushed from the transmit FIFO with the reset), and so
  does every first beat written then (lost with the FIFO's reset; the transmit side drops
  the frame's later beats, which have no first beat). A first beat written in the cycles
  between the reset's assertion and the fall of ``port_up`` is lost with the FIFO's reset
  too; it is outstanding until ``port_up`` falls and then owed. The record crossing's read
  side resets with the port's reset by the second core edge: a record taken before that
  counts its frame as sent, one not taken is lost and its frame owed, so every frame is
  counted exactly once; no record is visible while ``port_up`` is low (asserted,
  ``a_rec_port_up``). A record that comes back when nothing is outstanding
  belongs to a frame from before a core reset (its last beat waited in the output slice
  through the reset) and is dropped.
* **Events.** The port shows one event at a time: an owed frame first (kind reset), else
  the record at the crossing's head (kind sent, or bad with the abort mark). The merge in
  ``ita_ped_txev`` takes one port's event per cycle in round robin: a sent frame is ``o_evt_tx``
  (``idx`` = port, ``bytes`` from the record; registered); a bad one is the drop
  ``DROP_TX_ABORT_BAD`` with the record's bytes and an owed one ``DROP_TX_ABORT_RESET`` with
  0 bytes (the frames are counted exactly; the bytes of frames lost to a port reset are not
  kept), both through a one-entry staging register into the drop event queue, where they
  wait for its room and for a cycle without a discarded frame's push (``DROP_TX_DISABLED``,
  which keeps its timing); the merge takes an aborted frame only while the staging register
  is free. Every input of the merge's round robin is a register (the events, the staging
  register, the staged trace record below), so the merge does not lengthen the read
  arbitration's path.
* **Counters.** The observability unit counts ``o_evt_tx`` as the port's transmitted frames
  and bytes, and the two aborts in their drop-reason counter slots (:doc:`obs`,
  :doc:`registers`). A frame never appears in both.

Trace records
-------------

For a frame whose descriptor has ``trace`` set, with its ``trace_id``:

* ``o_trc_edit`` (``trc_edit_t``, ``last`` = 0), one cycle after the editor's stage B has
  the frame's last output word: port; ``routed`` (the MAC addresses were rewritten); the
  VLAN and MPLS operations *applied* (``VOP_NONE`` / ``MOP_NONE`` for an operation that does
  not apply, and for a frame that is not edited); ``trap_hdr`` = 1 on the CPU port; ``delta``
  (the length change, two's complement); ``len_out`` (the edited length, without the trap
  header); ``ttl_out``: the TTL of the rebuilt part's first label where labels are pushed or
  swapped, else the IP TTL or hop limit written by the decrement, else 0; ``vid_out``: the
  outer tag's VID on egress (0 without an outer tag), on a MAC port; 0 on the CPU port, whose
  frames are not edited and whose read context keeps no header presence bits (section
  "Storage"), so the record does not report the tag a trapped frame keeps. A discarded frame
  has no editor record.
* ``o_trc_tx`` (``trc_tx_t``, ``last`` = 1: the frame's trace ends here), one cycle after its
  transmit event is merged: port, ``len`` = the bytes of the event (0 for a port-reset
  abort), ``aborted`` and ``cause`` (0 known bad, 1 port-clock reset), ``ts`` = ``i_ts`` in
  that cycle; or, for a discarded frame, two cycles after its final read's grant (staged,
  then registered): ``aborted`` = 1, ``cause`` = 2 (transmit disabled), ``len`` = its length.
  In the cycle the staged record takes the tap the merge takes no event, so the tap carries
  one record per cycle.
* **Transmit trace table** (``ita_ped_txev``, an ``ita_ram_1r1w``). Every frame gets a
  sequence number on its port, counted at the dispatcher's first-word writes; the port's
  transmit events come in the same order, one per frame, and are counted the same way at the
  merge. With its first word each frame, traced or not, writes its trace flag and trace id
  at entry (port, sequence number mod ``trc_seq_depth()``); the merge reads the entry of the
  event's sequence number in the cycle it takes the event, and the word selects the record's
  valid flag and id in the next cycle, the cycle of ``o_evt_tx`` (the tap's other fields are
  registered; its valid flag and id pass one gate level after the table's read word, a flop
  or a register-file tile's output). Every traced frame
  therefore gets its transmit trace record: no record is lost. The depth per port is the
  power of two at or above ``tx_frames()``, the frames of one port that can be between the
  first-word write and the transmit event, in frames of the shortest length (60 bytes less
  the editor's largest shrink of 12 on a MAC port; 60 bytes and the 16-byte trap header on
  the CPU port): the egress FIFO (the oldest frame's first word and whole frames behind it),
  the transmit FIFO in beats, two in the transmit side (the frame on the stream and the
  next one's first beat in the output slice), the record crossing's four entries and one
  record not yet taken. Lab-min: 99 on a MAC port (6 + 86 + 2 + 5), 63 on the CPU port
  (4 + 52 + 2 + 5): 128 entries per port, 640 x 17 bits for the unit, in register-file
  tiles. Edge-switch: 17 (4 + 6 + 2 + 5) and 15: 32 per port, 288 x 17 bits. A first-word
  write that finds ``trc_seq_depth()`` frames of its port without their event is asserted
  against (``a_tt_room``); a frame's write precedes its event by at least two cycles (the
  egress FIFO, then its first beat into the transmit FIFO), so the table's read never meets
  the write of its own entry (``a_tt_no_same``). The table's sizing was chosen over carrying
  the trace flag and id with the frame, which would widen every word of the egress FIFO,
  every beat of the transmit FIFO (512 entries per port on Lab-min) and the record crossing
  by 17 bits.

Resets
------

* **Port clock reset** (``i_tx_rst_n[p]``, ``i_ctrl_rst_n``). The transmit FIFO comes out
  empty and the transmit side idle; the core side may still be writing the tail of a frame, so
  the transmit side drops beats until a frame's first beat. The interrupted frame and the
  frames flushed from the transmit FIFO are lost to the MAC and counted as
  ``DROP_TX_ABORT_RESET`` (see `Transmit records`_).
* **Core reset** (``i_rst_n``). The core side restarts empty (contexts, FIFOs, credits). The
  transmit side sees the core reset through its own ``ita_reset_sync`` and a two-flop
  synchronizer (``core_up``): the transmit FIFO's read side resets with its own synchronizer
  at the first or second port edge after the assertion, ``core_up`` falls at the second or
  third, and only ``core_up`` selects the transmit side's state, which the core reset does
  not clear (the open frame, the pending abort, the output slice). A frame it is sending
  waits for its next beat meanwhile (at the first edge one more beat can still pass) and is
  ended, when ``core_up`` falls, with one extra beat carrying ``tlast`` and ``tuser`` (abort,
  ``tkeep`` = 0x01, data zero), so the MAC sends it with a bad FCS instead of waiting. Beats
  already in the output slice (two entries) leave before it. ``core_up`` rises at most five
  port cycles after the core reset's release, long before the first frame after the reset
  (behind the core side's init sweep) reaches the transmit FIFO.
* The underrun check is disabled while the core domain is in reset and while the abort beat
  is pending, and a missed beat counts as an underrun only if ``core_up`` is still high two
  cycles later (the transmit FIFO empties up to two cycles before ``core_up`` falls); the
  underrun toggle follows two port cycles after the missed beat.

Tables
------

``TBL_PED_NHOP`` (0x80): see `Next-hop rewrite half`_. Other table ids: no response
(``o_ta_rsp`` = 0). The unit has no registers of its own; the transmit enables come from
``PORT_CTRL(p).TX_EN`` and the router MAC from ``ROUTER_MAC`` of the control unit
(:doc:`registers`).

Assertions
----------

``ita_ped``: response aligned with the read tags (``a_rsp_aligned``) and for the same port
(``a_rsp_port``), dequeue port in range, read pointer inside the buffer, the dequeue
response's head cell and length and every arriving next-cell pointer within the
configuration's bits that the read contexts keep (``a_deq_in_cfg``, ``a_next_in_cfg``),
grant index matches the grant, no read on ``o_rd_req`` in the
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
``ita_ped_side``: an entry never written while its descriptor waits, every first read
finding its entry written (``a_side_free``, ``a_side_live``; the flags exist in simulation
only). ``ita_ped_edit``: slot port in range, the merge never needs a word the configuration does
not keep (``a_msel_prev2``), slot credits one-hot and never with a written word, no bubble
as a first slot, a plan RAM entry never written while its frame has slots to come
(``a_plan_free``) and every slot of a sent frame reading an entry in use (``a_plan_live``;
the flags behind both exist in simulation only). ``ita_ram_fifo`` (``HEAD_RAM`` = 1): no pop
without a head, no push into a full FIFO, count equal to the words held, head stable until
popped.
``ita_ped_eport``: no credit taken with none left.
``ita_ped_disp``: write strobe one-hot, port in range. ``ita_ped_eport``: egress FIFO never
overflows, credits plus occupancy never exceed the depth, header FIFO never overflows (CPU),
transmit FIFO depth against the threshold or the largest frame (elaboration).
``ita_ped_gearbox``: header present with a CPU frame's first word, no write while full, beat
index inside the word, no header beats on a MAC port. ``ita_ped_tx``: no underrun (a missed
beat with the core domain still seen up two cycles later), no frame start inside a frame
(outside a core reset), no frame start while paused, AXI4-Stream beat
stable while not taken, ``tkeep`` full before the last beat. Transmit records:
``ita_ped_eport`` an event taken only when shown (``a_ev_take_vld``), owed and outstanding
frames inside their counter (``a_owed_no_wrap``), the record crossing never written while
full (``a_rec_no_overflow``), no record visible while the port's reset is seen
(``a_rec_port_up``); ``ita_ped_txev`` at most one event merged per cycle
(``a_ev_gnt_onehot``) and only from a port that shows one (``a_ev_take_vld``), never a
discarded frame's and an aborted frame's drop event in one cycle (``a_drop_one_writer``),
the drop queue written only with room (``a_drop_push_room``), the staging register free
when the merge takes an aborted frame (``a_ab_free``), the drop event held while busy
(``a_drop_held``), the dispatcher's write strobe one-hot (``a_wvalid_onehot``), and for the
transmit trace table fewer than ``trc_seq_depth()`` frames in flight per port at a
first-word write (``a_tt_room``), no event without a frame written (``a_tt_order``), no
read of an entry in its write cycle (``a_tt_no_same``); elaboration: the table's depth
within half the sequence number's range. The common cells add theirs
(FIFO, credit counter, arbiter, slice).

What was run
------------

This revision (the core reset in the transmit side and the port's reset in ``ita_ped_eport``
through a reset synchronizer and then a two-flop synchronizer, see `Resets`_ and
`Transmit records`_; the transmit FIFO's write-side hold after a port reset removed, since
the write side now leaves reset with ``port_up``), with its results:

* ``make test TB=ped`` (both configurations): the 20 runs pass, ``reset`` and ``reset_min``
  among them. ``make test TB=top CFG=lab``, runs ``reset_domains``, ``reset_traffic``,
  ``interrupts``, ``table_writes``, and ``reset_domains`` on the Edge-switch: the five pass.
  ``make lint`` and ``make elab``: clean. A cycle-based simulation takes a reset at one edge
  in every register, so no run could show the hazard itself; the runs' checks of the
  streams, the transmit events and trace records and (at the top level) the counters pass
  with the two or three cycles of the synchronizers.
* Not run: synthesis, placement and timing of the unit after this change; coverage.

The previous revision (Lab-min size: the core-side egress FIFO's head from its RAM's read register
(then ``ita_ped_egq``, now the common ``ita_ram_fifo`` with ``HEAD_RAM`` = 1); the editor's plan, header snapshot and previous words in RAMs at the
frame's entry of its port; the descriptors' side fields in the side RAM until the frame's
first read (``ita_ped_side``); descriptor fields, pointers and counters in the
configuration's bits; a trap
header FIFO of four entries; the transmit side's slice with the beat's byte count instead
of ``tkeep``), with its results:

* ``make BUILD=<dir> JOBS=2 synth-unit UNIT=ped UNIT_STEP=synth ITA_CFG=lab`` (the line of
  ``syn/unit/summary.sh``), each step on the work tree of this revision as it then stood
  (the other units' files as their owners had them): before these changes 75,137 cells,
  13,216 flip-flops, 61 macros, 23,808.8 um2; egress FIFO head from the RAM, plan RAM,
  configuration's bits of the head cell and length 56,566 cells (10,121 flip-flops, 67
  macros); with the snapshot and previous-word RAMs and four trap header entries 44,967
  (7,695, 79); with the descriptor bits kept explicitly (``desc_trim``) and the counters'
  widths 43,324 (7,166, 79); with the side RAM 40,135 (6,384, 80, 20,443.5 um2); with the
  read counter's width and the slice's byte count 39,673 (6,329, 80); with the side RAM in a
  module of its own (``ita_ped_side``, this revision's final state) 39,695 cells, 6,329
  flip-flops, 80 macros, 20,382.7 um2: within the 40,000 cells that the unit-by-unit layout
  aims at, by 305 cells.
  What remains, flip-flops read from the netlist: the editor's pipeline words and stage
  records (1,259, the previous-word forwarding register's 256 among them), the transmit
  sides' output slices (710), the read tag pipeline and table-access response (647), the
  descriptor FIFOs (550) and the contexts' descriptors (265), the next-hop table's parts in
  flops (464), the trap header FIFO (302) and the record crossings (300).
* ``make test TB=ped`` (both configurations): the 20 runs pass, ``ped/lab/reset`` included,
  which is listed as a known failure (a trap-stream frame taken as its clock's reset began).
  Why it passes now was not traced; the timing of this revision's egress path differs (one
  cycle more from the egress FIFO write to its head), and the limitation of the record
  crossing behind the failure is unchanged (`Known limitations`_).
* ``make test TB=top CFG=lab``, runs ``edits``, ``idle_latency``, ``random_unicast``,
  ``routed``, ``trace`` (one build of the final state): the five pass. ``idle_latency``
  printed bridged 64 B 35 cycles, 1,500 B 19, routed 64 B 36, 1,500 B 20 (target 40), as
  before (its measurement point, the egress FIFO write, is ahead of the FIFO's extra cycle);
  ``trace`` read back and compared 462 tracer records, as before. (The files were changed
  after these runs and the dispatcher testbench's in comments only.)
* ``make test TB=top CFG=edge``, run ``line_rate`` (the final state): passes, 20,000 64-byte
  frames predicted and received, 0 drops, scoreboard clean.
* ``make lint`` (whole design, both tops) and ``make elab`` (both configurations): clean.
* ``make BUILD=<dir> JOBS=2 synth-unit UNIT=ped UNIT_STEP=synth`` (Edge-switch, this
  revision before the side RAM's move into ``ita_ped_side``; not repeated after it): 180,025
  cells, 29,658 flip-flops, 166 macros, 65,280.5 um2 (no
  figure of the same target before these changes on this tree; the implementation chapter's
  earlier Edge-switch figure is of another revision and RAM map). The core-side egress FIFOs
  are 18,810 of the flip-flops (nine ports of 4 x 521 bits and their pointers): in
  register-file tiles a FIFO would take twelve 32 x 46 tiles (about 2.7 times the flops'
  area, halo included), so it stays in flops, where the RAM map leaves it (`Not built yet`_).
* Not run: placement and timing of the unit after these changes (either configuration);
  a formal equivalence check of the editor's RAMs against the previous revision's
  registers (the evidence for the same behaviour is the dispatcher testbench's runs, every
  output byte against the bench's model, and the top-level runs above).

The previous revision (transmit event merge, drop event queue and transmit trace record moved from
``ita_ped`` into ``ita_ped_txev``; the two trace slots per port replaced by the transmit
trace table, `Trace records`_), with its results:

* ``make test TB=ped`` (both configurations): 19 of 20 runs pass; ``ped/lab/reset`` fails as
  before, with the same two errors (a CPU-port frame without ``o_evt_tx``, 26
  ``DROP_TX_ABORT_RESET`` events for 25 frames lost: the record crossing's known limitation).
  Every run's log equals, line for line, the log of the same run on the previous revision
  (run from a copy of the tree, not a make target of the repository), except the two
  summary lines of the trace records: each run now prints ``missing 0``, where the previous
  revision missed 4 to 174 transmit trace records per Lab-min run and 8 to 2,555 per
  Edge-switch run (``linerate``: 2,332 records then, 4,887 now). The bench still treats a
  missing record as allowed where two slots could have been full (its rule follows the
  previous revision); that it is now always required is a request to the bench's owner.
* ``make test TB=top CFG=lab``, runs ``random_unicast``, ``edits``, ``idle_latency``,
  ``trace``, ``reset_domains``: the five pass; ``idle_latency`` printed bridged 64 B 35
  cycles, 1,500 B 19, routed 64 B 36, 1,500 B 20 (target 40), as before.
* ``make test TB=top CFG=edge``, run ``line_rate``: passes, 20,000 64-byte frames sent and
  delivered, 0 drops, scoreboard clean; run ``trace``: passes, 1,724 records compared, and in
  the two phases that overfill the record RAM COMPLETE equals the LAST records the model
  predicted (139 of 139 in stop mode, 134 of 134 in wrap mode).
* ``make synth-unit UNIT=ped UNIT_STEP=synth ITA_CFG=lab``: 74,956 cells (61 macros among
  them), 13,219 flip-flops, 23,801 um2; the previous revision, same target: 76,385 cells (58
  macros), 13,492 flip-flops, 23,153 um2. The table takes three register-file tiles (640 x
  17 bits); the unit is still above the 40,000 cells that the unit-by-unit layout aims at.
* ``make lint``, ``make elab``: clean.
* Not run: a formal equivalence check of the split against the previous revision (the
  evidence for "no change of behaviour" is the line-for-line equal bench logs above);
  the bound ``tx_frames()`` is argued, not proven (``a_tt_room`` checks it in simulation;
  no run was made that fills a port's transmit FIFO with shortest frames behind a paused
  MAC).

The previous revision (transmit records, trace taps, Lab-min size), with its results:

* Throughput of the dispatcher testbench's ``linerate`` run (Edge-switch): traced cycle by
  cycle in a debug build (port 0's transmit side), traffic starts about 2,650 tx_clk cycles
  after the run's start, because no dequeue is made before ``o_init_done`` (the next-hop
  sweep of 4,096 cycles) and the bench's table preload; from then on the port carries a
  beat in every tx_clk cycle (tx cycles 2,700 to 12,300). The run's window opens 600 core
  cycles after its start, so it holds about 1,725 busy cycles of 4,000: the 43 % it prints.
  The read contexts, the descriptor credits and the egress credits are not the limit; the
  RTL is unchanged for it. The window's start is the bench's (a request to its owner).
* The dispatcher testbench's ``smoke`` run: the failing pairs are all on disabled ports; a
  discarded frame has no plan and no bubbles (`Read contexts`_), so its next frame's first
  read comes 1 cycle after its final read, which the bench counts against the bubbles of the
  edit the frame would have had. The latency table now says so; the RTL is unchanged for it.
* ``make test TB=ped`` (both configurations) on this revision: its runs fail (listed as known
  failures): the bench expects ``o_evt_tx`` at a fixed cycle after the final read and a bad
  frame in ``o_evt_tx``, which this revision changes (`Transmit records`_).
* A copy of the dispatcher testbench (not in the repository, not a make target) with the
  linerate window opened after ``o_init_done``, no bubbles for discarded frames, transmit
  events expected at the MAC's receipt of each frame (within 80 core cycles, in order per
  port, with the stream bytes), bad frames as ``DROP_TX_ABORT_BAD``, port-reset aborts
  counted against the frames lost, and the trace taps matched by port and trace id (kind,
  cause, length; ``len_out``): the ten runs of each configuration pass; linerate on
  Edge-switch: 4,000 beats in 4,000 tx_clk cycles on every MAC port (3,999 in 3,999 on
  some). In the reset runs of Lab-min the reset aborts equal the frames lost (22 and 22, 24
  and 24). The bench's descriptors set ``trace`` in about half of the frames, far more than
  two traced frames per port in flight: many of them have no transmit trace record (see
  `Known limitations`_), every record that came matched its frame. Not checked there: the
  trace records' operations, ``ttl_out``, ``vid_out`` and ``ts``.
* Lab-min size, ``make BUILD=<dir> JOBS=2 synth-unit UNIT=ped UNIT_STEP=synth ITA_CFG=lab``
  (the line of ``syn/unit/summary.sh``): before this revision's changes 103,868 cells,
  19,637 flip-flops, 40 macros, 25,561 um2; after them 76,385 cells, 13,492 flip-flops, 58
  macros, 23,153 um2. Steps: descriptor record and Lab-min egress FIFOs as RAM arrays 88,597
  cells (the unit wrapper did not yet drive the trace taps then); with the next-hop tables
  split at the tile width 78,140; with the gearbox reading the FIFO head and the per-port
  descriptor fields 76,385. The aim of 40,000 cells is not reached: what is left is mostly
  per-port state in flops (read contexts' descriptors, the editor's plan, snapshot and
  previous words, each with its port multiplexer) and the pipeline registers; arrays of five
  ports are below the 16 words at which the RAM map considers register-file tiles.

* ``make lint`` (Verilator ``-Wall`` and slang on both tops, ``verible-verilog-format
  --verify``) and ``make elab`` (both configurations): clean.
* ``make test TB=top CFG=lab``, runs ``random_unicast``, ``edits``, ``routed``,
  ``idle_latency``, ``reset_domains``, ``counters``: the six pass. ``idle_latency`` printed,
  last ingress word to the first egress FIFO write: bridged 64 B 35 cycles, 1,500 B 19;
  routed and edited 64 B 36, 1,500 B 20 (Lab-min; target 40).
  Run ``trace`` (the tracer's records read back against the model's, the editor and
  transmit records among them): passes, 462 records compared.
* ``make test TB=top CFG=edge``, runs ``line_rate``, ``idle_latency``, ``edits``:
  ``line_rate`` delivered all 20,000 64-byte frames (0 drops, scoreboard clean);
  ``idle_latency`` printed bridged 64 B 36 cycles, 1,500 B 19, routed and edited 64 B 36,
  1,500 B 19 (target 40); ``edits`` scoreboard clean. Each of the three prints TEST PASSED
  and is marked failed all the same by one assertion of the observability unit's capture
  store RAM (read address out of range) in the first cycle, which is not this unit's;
  ``line_rate_25g``: all 20,000 frames delivered, 0 drops, scoreboard clean, marked failed
  by the same assertion.

With the editor (previous revision):

* Lint of the whole design, both tops: ``verilator --lint-only -Wall`` and ``slang``: no
  finding in this unit's files; ``verible-verilog-format --verify`` on them: clean.
* A private smoke bench (not in the repository, not a make target): the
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
* A development bench, not part of the repository and not a make target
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

* The Edge-switch egress FIFOs (4 words of 521 bits) stay flop FIFOs (``ita_sync_fifo``):
  below the 16 words at which the RAM map considers register-file tiles, and in tiles each
  would take twelve 32 x 46 tiles, about 2.7 times the area of its flops by the RAM map's
  figures (a deeper RAM FIFO, as on Lab-min, would be larger still).
* Lab-min placement and timing of this revision (the size is within the unit-by-unit
  layout's aim after synthesis, by 305 cells; `What was run`_).
* The transmit trace table's depth per port is a power of two (128 on Lab-min for 99 frames
  in flight): per-port pointers that wrap at ``tx_frames()`` would fit the table into two
  register-file tiles instead of three.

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
* A frame lost to a port-clock reset is counted as ``DROP_TX_ABORT_RESET`` with 0 bytes: the
  frame count is exact, the bytes of such frames are not kept.
* A frame whose last beat the MAC took less than the record crossing's delay (a port cycle
  and 4 to 5 core cycles) before a reset of its port clock is counted as aborted: its record
  is lost with the crossing's reset.
* A frame whose last beat waits in the output slice through a whole core reset (the MAC not
  ready all that time) makes a record after the reset: it is dropped when no frame is
  outstanding yet, else it stands for the first frame after the reset (the count is right,
  the bytes are the older frame's; that frame's own record is then dropped).
* An aborted frame's event waits for room in the drop event queue, which drains only while
  the merge into ``drop_core`` is not busy; meanwhile the port's later records wait in its
  record crossing (four entries). A run of known-bad frames on one port while the merge stays
  busy could fill it (asserted, ``a_rec_no_overflow``); with store-and-forward admission no
  bad frame reaches the dispatcher.
* The transmit trace table's depth rests on the frame count of `Trace records`_ (shortest
  frame, whole FIFOs); it is not proven formally: a port with more frames in flight would
  overwrite an entry, which ``a_tt_room`` catches in simulation, not in silicon (no counter
  of the tracer counts such a record).
* A descriptor longer than the configuration's largest frame would never commit in a
  store-and-forward transmit FIFO and stall its port. BM never issues one (it counts the
  length from the words, and the aggregator truncates at the port maximum); the read context
  asserts it (``a_len_max``).
* The transmit and trap crossings rely on the minimum reset length of the integration
  chapter (two cycles of the slowest clock): a shorter core reset with the slow ``ctrl_clk``
  read side of the trap stream could leave the crossing FIFO's pointers out of step.
