Ingress aggregator (ING)
========================

The ingress aggregator takes frames from the MAC ports (one receive clock domain each) and
from the CPU inject stream (control clock), checks them, stores each source's frames in a
dual-clock store-and-forward FIFO and puts them on the core bus towards the parser, one word
per core cycle. It follows the packet convey rules of "Design Methodology of Configurable
High Performance Packet Parser for FPGA" (section III.A): a frame starts on any 8-byte lane
of the core word, and one word carries the tail of one frame and the head of the next.

RTL: ``rtl/ing/`` (file list ``rtl/ing/ing.f``), top module ``ita_ing``, unit package
``ita_ing_pkg``.

Function
--------

* Per MAC port, in its ``rx_clk``: a 64-to-core-width gearbox builds rows of ``CFG.CORE_W``
  bits (beat *i* of a row in lane *i*; every frame starts at byte 0 of a new row) and writes
  each row into the port's packet FIFO as it completes. At the frame's end the last row, the
  commit of the frame and its status entry (length, error, truncation) are written in one
  cycle. A frame is visible to the core side only once committed (store and forward).
* Frame checks at write, with the drop reason counted on the event bus
  (``o_evt_drop_ing``, ``idx`` = ``ita_pkg::drop_reason_e``, ``bytes`` = bytes received):

  .. list-table::
     :header-rows: 1

     * - condition
       - action
       - reason
     * - receive disabled (``i_rx_enable`` low), init sweep not done (``i_init_done`` low),
         or the port's maximum length not yet received, at the frame's first beat
       - whole frame discarded
       - ``DROP_RX_DISABLED``
     * - frame shorter than 60 bytes (``MIN_FRAME``)
       - rows written so far rewound
       - ``DROP_RUNT``
     * - packet or status FIFO full when a row or the status entry is written
       - partial frame rewound (write pointer back to the last commit), rest of the frame
         discarded
       - ``DROP_ING_OVERFLOW``
     * - frame longer than the port's maximum
       - committed at the maximum, marked ``err`` and ``err_trunc``, rest discarded
       - none here (the buffer manager drops it as ``DROP_OVERSIZE``)
     * - ``tuser`` on the last beat
       - committed, ``err`` on the frame's last core word
       - none here (the buffer manager drops it as ``DROP_MAC_ERROR``)
     * - CPU frame with an invalid inject header (below)
       - whole frame discarded
       - ``DROP_INJECT_HEADER``

  One frame has one reason: the reason found at its first beat, else runt (a short frame
  that also overflowed is a runt), else overflow. The event is issued at the frame's last
  beat, with the bytes received up to it (saturating at 16,383); the bytes of a dropped inject
  frame exclude its 16-byte inject header.
* CPU inject (AXI4-Stream slave with tready, ``ctrl_clk``): source index ``CFG.NPORTS`` (the
  CPU port), its own packet, status and event FIFOs; the inject header is decoded from the
  frame's first beat and stripped (next section). The payload is limited to
  ``CFG.MAX_FRAME_B`` (truncated and marked above it) and a payload below 60 bytes is a runt.
  The inject stream is back-pressured instead of dropped: tready is high while the init sweep
  is done and the packet, status and event FIFOs all have room, or while the rest of a dropped
  or truncated frame is discarded. So the CPU port never drops for overflow and never loses a
  drop event, and frames offered before the init sweep wait.
* SOP metadata (``ita_pkg::sop_meta_t``) with each frame's start: ``src_port`` is the MAC
  port, or the CPU port for an injected frame; ``len`` the frame length as delivered (after
  truncation, without the inject header); the inject fields (``inj_mode``, ``inj_port``,
  ``inj_queue``, ``trace``, ``trace_id``) from the inject header, zero (``INJ_NONE``) for a
  MAC frame; ``ts`` is ``i_ts`` in the cycle the frame's start word enters the packer's
  output register, the cycle before the word is first offered on the core bus (a wait behind
  a stalled bus before that is not in it).
* Core side (``core_clk``): packet-level round robin over the sources that hold a complete
  frame, a row prefetch per source, a row reader with two slots and the packer (below); one
  word per cycle; ``o_evt_rx`` (``idx`` = source port, ``bytes`` = ``len``) once per frame,
  as its first row enters the packer.
* Nothing is scheduled onto the core bus before ``i_init_done`` (the AND of the units' init
  sweeps, wired by the top level); MAC frames that start before it are dropped as above and
  the inject stream waits.
* Table ``TBL_ING_PORT`` (read only), described below.

CPU inject header
-----------------

Sixteen bytes in front of every injected frame, byte 0 first on the stream (``tdata[7:0]``
of the frame's first beat); the layout is the one in ``ita_pkg``:

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - use
   * - 0
     - mode (``inject_mode_e``)
     - ``INJ_PIPELINE`` (1): through the pipeline as if received on the given port;
       ``INJ_DIRECTED`` (2): to the given egress port and queue
   * - 1
     - flags
     - bit 0: trace
   * - 2
     - port
     - pipeline mode: the MAC port the frame acts as received on; directed mode: the egress
       port (the CPU port included)
   * - 3
     - queue
     - directed mode: egress queue; ignored (delivered as zero) in pipeline mode
   * - 4-5
     - trace id
     - most significant byte first
   * - 6-15
     - reserved
     - zero; not checked

The header is invalid, and the frame dropped as ``DROP_INJECT_HEADER``, when the mode byte is
neither 1 nor 2; in pipeline mode when the port byte is not a MAC port (0 .. NPORTS-1); in
directed mode when the port byte is above the CPU port or the queue byte is not below
``CFG.NQUEUES``; or when the frame ends on the header's first beat. A frame that ends on the
header's second beat has no payload and is a runt.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - clock
     - meaning
   * - ``i_core_clk``, ``i_core_rst_n``
     - in
     - core
     - core clock and its synchronized reset
   * - ``i_rx_clk[p]``, ``i_rx_rst_n[p]``
     - in
     - rx[p]
     - receive clock of MAC port p and its synchronized reset
   * - ``i_rx_tvalid/tdata[63:0]/tkeep[7:0]/tlast/tuser[p]``
     - in
     - rx[p]
     - MAC-client receive stream, no tready; tkeep contiguous from bit 0 and used on the last
       beat only (every other beat counts 8 bytes); tuser used on the last beat only
   * - ``i_ctrl_clk``, ``i_ctrl_rst_n``
     - in
     - ctrl
     - control clock and its synchronized reset
   * - ``i_inj_tvalid``, ``o_inj_tready``, ``i_inj_tdata[63:0]``, ``i_inj_tkeep[7:0]``,
       ``i_inj_tlast``
     - in/out
     - ctrl
     - CPU inject stream, each frame led by the 16-byte inject header
   * - ``i_rx_enable[NPORTS]``
     - in
     - core
     - receive enable per port (register ``PORT_CTRL.RX_EN``), quasi-static, synchronized
       into rx[p], applied per frame
   * - ``i_max_len[NPORTS]`` (``len_t``)
     - in
     - core
     - largest frame per port in bytes (register ``PORT_MAX_LEN``); crossed by a continuously
       repeated ``ita_cdc_handshake``, clamped to 60 .. ``CFG.MAX_FRAME_B``, sampled at each
       frame's first beat
   * - ``i_init_done``
     - in
     - core
     - AND of the units' init sweeps (``STATUS.INIT_DONE``); synchronized into every source
       domain and used by the scheduler
   * - ``i_ts`` (``ts_t``)
     - in
     - core
     - free-running timestamp for ``meta.ts``
   * - ``i_ta_req`` / ``o_ta_rsp``
     - in/out
     - core
     - table-access bus; ING owns ``TBL_ING_PORT``
   * - ``o_core_vld``, ``i_core_rdy``
     - out/in
     - core
     - core bus handshake; a word is transferred when both are high; a word offered is held
       stable until taken
   * - ``o_core_data[CFG.CORE_W]``
     - out
     - core
     - core word, byte 0 in bits 7:0, lane *i* in bits 64i+63:64i
   * - ``o_core_ctl`` (``core_ctl_t``)
     - out
     - core
     - start mark, start lane and SOP metadata; end mark, end byte, error marks
   * - ``o_evt_rx`` (``cnt_evt_t``), ``o_evt_drop_ing`` (``cnt_bulk_evt_t``, one bulk event per
       cycle at most)
     - out
     - core
     - receive event per frame; the ingress drops of one source and reason gathered in a
       counting slot, one bulk event per cycle
   * - ``o_irq_drop``
     - out
     - core
     - one-cycle pulse with every ``o_evt_drop_ing`` bulk event

ING has no registers of its own: the receive enable and the maximum length come from the
control unit's registers ``PORT_CTRL(p)`` and ``PORT_MAX_LEN(p)`` (chapter "Registers"),
the status from table ``TBL_ING_PORT``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - clock
     - content
   * - ``ita_ing_port`` (one per MAC port)
     - rx[p] / core
     - level synchronizers (enable, init done), the length handshake and clamp, the
       post-reset frame alignment, ``ita_ing_wr``, the packet, status and event FIFOs, the
       source-reset indication for the core side
   * - ``ita_ing_inj``
     - ctrl / core
     - inject header decode and check, tready, ``ita_ing_wr``, the CPU FIFOs
   * - ``ita_ing_wr`` (in each source)
     - source
     - gearbox, frame checks, FIFO writes, commit, rewind, status entry, drop event
   * - ``ita_ing_pf`` (one per source)
     - core
     - one row register behind the packet FIFO's output: the source's oldest two rows
   * - ``ita_ing_pick``
     - core
     - head register per source, eligibility, round robin (``ita_rr_arb``), status pop,
       frame queue (``ita_sync_fifo``, 4 entries)
   * - ``ita_ing_rdr``
     - core
     - row reader: current and next frame, two-slot row register, frame aborts after a
       source reset
   * - ``ita_ing_pack``
     - core
     - lane rotation, accumulator word, marks, two-entry output slice (timestamp insertion),
       ``o_evt_rx``
   * - ``ita_ing_evt``
     - core
     - event FIFOs read every cycle into counting slots, round robin over the slots onto
       ``o_evt_drop_ing``
   * - ``ita_ing_tbl``
     - core
     - ``TBL_ING_PORT`` responses (common front end ``ita_ta_front``, direct answers)

Source side
-----------

The frame writer (``ita_ing_wr``) keeps the row being assembled, the lane of the next beat,
the payload byte count and the frame state (in a frame, dropped with a reason, committed
truncated). A row is written in the cycle its last beat arrives, merged with that beat, so the
write path is one add (the byte count), one compare (against the maximum) and the FIFO
write enable. The maximum length is taken with the frame's first beat and held for the frame,
so a change of ``i_max_len`` applies from the next frame and the rows written never exceed the
length committed. The status entry holds the frame length minus one (``lastpos``), from which
the core side derives the row count and the last byte without an add.

After a reset of its domain a MAC port takes a frame only after it has seen a cycle without
tvalid or a last beat, so the tail of a frame cut by the reset is not taken as a frame. The
source-side logic is also reset by the core reset (through ``ita_reset_sync``), like the
write sides of the FIFO cells, so a core reset never leaves a half-written frame in a FIFO.

Core side
---------

Scheduler (``ita_ing_pick``)
    The FIFO cell makes a committed frame visible one row per write cycle after the commit
    (a gray pointer crosses one step at a time), so a status entry can be visible before its
    rows. A source is eligible only when its visible rows (FIFO level plus the prefetch
    register) exceed the rows it still needs: the rows claimed by frames scheduled before
    (``claimed_r``: increased at each pick by the frame's rows, decreased by the rows the
    reader takes), the pick in flight and the head frame's rows minus one. The oldest status
    entry of each source waits in a head register, the FIFO's output shows the one after it.
    Cycle *t* registers the need of the head (one add) and the visible rows less the rows of
    the entry after the head; cycle *t+1* compares, arbitrates round robin, pops the head and
    registers the pick; cycle *t+2* adds the pick to the claims and writes the frame queue.
    A source picked in cycle *t* has the entry after its old head as its head in *t+1*, and
    the second comparison decides it, so one frame is picked every cycle, also from one
    source. Rows taken are subtracted from the claims one cycle late (registered) and from
    the snapshot at once, so that claims and level describe the same cycle. The pick is made
    only while the frame queue has room for it and for the pick in flight, and only after
    ``i_init_done``. Frames of one source leave in their arrival order; the order between
    sources is the round robin's.

Row prefetch (``ita_ing_pf``)
    One register of ``CFG.CORE_W`` bits behind each packet FIFO's first-word-fall-through
    output. The row reader sees the source's oldest row and the row after it and takes up to
    two rows of one source in a cycle. The register refills from the FIFO whenever it is
    empty (or its row was taken alone) and the FIFO has a row; the FIFO delivers one row per
    cycle, so after a cycle with two rows taken the register is full again only after a cycle
    in which the source gives one row or none.

Row reader (``ita_ing_rdr``)
    Holds the current frame (A) and the next one (B, from the frame queue). Each cycle in
    which its row register is free or taken by the packer it reads A's next row into slot 1
    (a source multiplexer over the prefetch outputs). In the cycle of A's last row it moves B
    up, so one-row frames follow each other every cycle. When A's last row does not reach the
    end of the packer's word (the reader tracks the packer's lane pointer) and B is ready, B's
    first row goes into slot 2 in the same cycle: another source's oldest row or the same
    source's second row. If B was not ready then, and the packer is stalled while A's last row
    waits in the row register, B's first row is added to slot 2 later (``late``), so a stall
    does not leave a half word behind. The frame registers load whenever they are free, also
    while the packer is stalled. Each row carries first, last, the lanes in use (all but the
    last row are full), the last byte of the frame in the row, the error marks and the
    metadata (``len`` = ``lastpos`` + 1).

Packer (``ita_ing_pack``)
    The lane pointer ``ptr`` is the first free lane of the word being built (the accumulator
    holds lanes 0 .. ``ptr``-1). Slot 1 is rotated by ``ptr`` lanes (output lane *j* = row
    lane *(j - ptr) mod lanes*, a lane multiplexer, no byte shifter), slot 2 by ``ptr`` plus
    slot 1's lanes, and both are merged with the accumulator. If the lanes reach the word's
    end, the word goes out and the lanes past it start the next word (the accumulator);
    otherwise the merged word waits for the next row. So each frame starts on the lane after
    the previous frame's last lane and a word carries the tail of one frame and the head of
    the next. When the packer advances without a row and the accumulator holds only ended
    frames, the accumulator goes out as it is and the next frame starts at lane 0 of a new
    word (a flush), unless the core bus held its word in the previous cycle (a registered
    flag): a flushed word would only wait behind that one, so the lanes are kept for the next
    frame. A word never goes out in the middle of a frame. A frame of at least 60 bytes fills
    at least eight lanes, so a word holds at most one start and one end. The output slice, an
    output register and a skid entry (the same handshake as ``ita_skid_buf``), decouples
    ``i_core_rdy`` from the packer's enable ``o_adv`` and writes ``meta.ts`` as a word enters
    the output register.

One word per cycle
------------------

Claim: in every cycle in which the packer advances and the row reader holds a row of a
scheduled frame, a word goes out, unless the frame's last row is short and the next frame is
not ready (not yet scheduled, or its first row held by a source that gave a row in the
previous cycle and has its prefetch register empty). Argument, with L lanes per word and the
accumulator holding p < L lanes:

* A row that is not a frame's last is full (L lanes): p + L >= L, a word goes out.
* A last row of k lanes with p + k >= L: a word goes out.
* A last row with p + k < L: slot 2 carries the next frame's first row, which is full (a
  frame of more than one row has a full first row; a frame of one row has at least 60 bytes
  and fills the row, as the configuration check requires L <= 8): p + k + L >= L, a word
  goes out (asserted: ``ita_ing_rdr`` ``a_slot2_full``, ``ita_ing_pack`` ``a_slot2_rule``).
* In every case the lanes entering are at most p + k + L < 2L, so one word goes out and
  fewer than L lanes remain: the single accumulator never overflows and never needs two
  words in one cycle.
* The row reader has a row every cycle: frames are scheduled only with all their rows
  visible, so the current frame's next row is visible (an aborted frame uses filler rows);
  the next frame's registers are loaded whenever free, and the scheduler picks one frame per
  cycle from any source, more than the reader needs (it takes at most two frames' rows in a
  cycle only when the first of them ends).

Where a cycle without a word remains: consecutive frames of one source whose last row is
short, when that source's prefetch register is empty (the source alone delivers at most one
row per cycle, its FIFO's read port); at the end of a burst, the accumulator's last partial
word goes out one cycle after the last row; and when frames arrive slower than the bus (the
traffic's rate, not a loss).

Pipeline and latency
--------------------

Core cycles from the cycle a frame's status entry is at the status FIFO's output, with its
rows visible, to its first word on ``o_core_data`` (idle aggregator, bus ready): snapshot 1,
pick 1, frame queue 1, frame load 1, row register 1, packer and output slice 1: 6, by
construction. A frame whose last row leaves a partial word with nothing following puts that
word out one cycle later (the flush), or, while the bus holds its word, once it has taken
it. Before that come the source-side commit (at the last beat), the
crossing of the status entry (about 3 to 4 core cycles) and of the rows (one row per source
clock cycle after the commit, so a frame of R rows is visible about R source cycles after its
last beat). These figures are counted from the RTL, not measured by a make target.

Throughput
----------

The core bus carries ``CFG.CORE_W`` bits at 625 MHz: 320 Gb/s on Edge-switch, 80 Gb/s on
Lab-min. Eight ports at 390.625 MHz and 8 bytes a beat deliver at most 200 Gb/s with tvalid
held high, which on Edge-switch fills 62.5 % of the core words when every lane is used; the
packer uses every lane but the ones a flushed word leaves empty after a pause in the
traffic. 64-byte frames take one row and one word's lanes each: 390.6 million frames per
second for eight ports against 625 million words. Frames with a short last row (65 bytes:
nine lanes, two rows) need more than one row per frame; slot 2 lets the reader take two rows
in a cycle, so the bound is lanes, not rows (eight ports of 65-byte frames at tvalid held
high: 347 million frames, 391 million words per second). A single source alone is bound by
one row per cycle. On Lab-min four ports at line rate (100 Gb/s) exceed the 80 Gb/s of the
128-bit core bus, so sustained full load on all four ports overflows the FIFOs; that is the
configuration's size, not a loss in the aggregator.

RAMs and flops
--------------

FIFO storage is in ``ita_async_fifo`` (``ita_ram_2c``: one write port in the source clock,
one read port in the core clock); the sizes follow from ``ita_cfg_pkg`` (``ING_ROWS``,
``ING_CPU_ROWS``) and ``ita_ing_pkg``.

.. list-table::
   :header-rows: 1

   * - array, per source
     - Edge-switch
     - Lab-min
     - access
   * - MAC port packet FIFO (``CFG.CORE_W`` x ``CFG.ING_ROWS``)
     - 512 b x 512 (32 KiB, 3.5 frames of 9,216 B)
     - 128 b x 256 (4 KiB, 2 frames of 2,048 B)
     - write one row per ``CORE_W/64`` source cycles; read up to one row per core cycle
   * - MAC port status FIFO (``ing_st_t``, one entry per shortest frame the packet FIFO
       holds)
     - 16 b x 512
     - 16 b x 64
     - one write per frame; one read per frame
   * - CPU packet FIFO (``CFG.CORE_W`` x ``CFG.ING_CPU_ROWS``)
     - 512 b x 512
     - 128 b x 256
     - as the MAC ports, in ``ctrl_clk``
   * - CPU status FIFO (``ing_cpu_st_t``: status and inject fields)
     - 42 b x 512
     - 42 b x 64
     - one write per frame; one read per frame
   * - MAC port drop event FIFO (``ing_ev_t``)
     - 20 b x 8
     - 20 b x 8
     - one write per dropped frame; one read per cycle over all sources
   * - CPU drop event FIFO (``ing_ev_t`` and ``ing_inj_t``: the dropped frame's inject
       fields, for the packet tracer)
     - 46 b x 4
     - 46 b x 4
     - as the MAC ports'; the inject stream waits while it is full
   * - row prefetch register (flops)
     - 512 b
     - 128 b
     - one load and up to two rows taken per cycle
   * - head register of the scheduler (flops)
     - 46 b
     - 46 b
     - one load, one pick per cycle
   * - frame queue (``ita_sync_fifo``, flops)
     - 46 b x 4
     - 46 b x 4
     - one write and one read per cycle

Core side flops besides: the row register (two rows and their marks), the accumulator word
and the output slice (two words with their ``core_ctl_t``). The packet FIFOs hold at least
two largest frames (``cfg_check``). The status FIFO depth equals the number of shortest
frames that fit in the packet FIFO, so the packet FIFO fills first; both are checked at every
write. The FIFO cell's output register holds one entry beyond its RAM, so a full FIFO shows a
level of depth plus one, and the prefetch register one more row.

Hazards and their resolution
----------------------------

* Status before rows: eligibility by visible rows and claims (above); the row reader still
  waits on a row that is not visible, so a wrong level would cost cycles, never data.
* Overflow in the middle of a frame: the rewind discards every row since the last commit;
  commit and rewind never coincide (asserted).
* Maximum length changed during a frame: sampled at the frame's first beat.
* Core reset while a source runs: the source side is reset too; it restarts on a frame
  boundary.
* Reset of one source's domain while the core runs (a port's link reset): its FIFOs come out
  empty. The core side learns it through ``ita_reset_sync`` and ``ita_sync_2ff`` (at least two
  cycles) a few cycles later; meanwhile the FIFOs show no valid entry, so nothing is read
  from them (a row already in the prefetch register belongs to a frame already read out and
  may still be taken). The source is then not picked, its head register, prefetch register
  and claims are cleared, and the frames already scheduled from it are aborted: a frame whose
  first row has not gone out is skipped, a frame in progress is completed with filler rows
  (no FIFO read) and marked ``err``, so the core bus keeps the length it announced. The frames
  to abort are found by counting: frames of one source are queued in order, so they are that
  source's first queued frames at the time the reset is seen.
* Packer bubble in the middle of a frame: the accumulator holds; only a word whose frames have
  ended is flushed, and only in a cycle in which the packer advances without a row and the
  bus did not hold its word in the previous cycle; the packer hands that flag to the row
  reader, which predicts the flush exactly (``flush_now``), so its lane pointer and the
  packer's agree (asserted).

Drop events
-----------

Each source writes at most one event per frame, at the frame's last beat, into its event FIFO
(``ita_async_fifo`` ``PKT=0``; 8 entries for a MAC port, ``ita_ing_pkg::EVT_AW``; 4 for the CPU
source, ``EVT_CPU_AW``: the inject stream is back-pressured while that FIFO is full, so no
event is lost at any depth, and the depth only sets how many dropped inject frames in a row
pass before the stream waits for the core side). The core side (``ita_ing_evt``) reads every
FIFO in every cycle in which it holds an event and adds the event into a counting slot of its
source and reason (one slot per drop reason that the source can have: a MAC port DROP_RUNT,
DROP_ING_OVERFLOW and DROP_RX_DISABLED, the CPU source DROP_RUNT and DROP_INJECT_HEADER; the
CPU source is back-pressured instead of overflowing and waits for the init sweep, and an event
of another reason is asserted never to come). A round-robin arbiter over the non-empty slots
sends one slot per cycle on ``o_evt_drop_ing`` as one bulk event (``cnt_bulk_evt_t``: reason,
packets, bytes) and empties it. Sizing (chapter "Observability unit", "Event path and its
bound"):

* A MAC port writes at most one event per cycle of its own clock (390.625 MHz), slower than
  the core clock, and its FIFO is read every core cycle, so it holds at most the events of
  one pointer round trip (at most 7 of 8); no event finds it full (asserted in
  ``ita_ing_port``), whatever the drop rate, one-beat runts with tvalid held high included.
  The margin is one entry; the storm of one-beat runts of the aggregator bench (``make test
  TB=ing``, run ``tbl``, both configurations) loses no event at 8 entries.
* A non-empty slot is sent within NSLOT - 1 grants (NSLOT = 3 x the MAC ports + 2: 26 on
  Edge-switch, 14 on Lab-min) and holds at most NSLOT events, within the bulk event's 7-bit
  packet and 21-bit byte fields (asserted; checked at elaboration).
* The ``evt_lost`` flag of ``TBL_ING_PORT`` stays in the table and reads 0.

Table TBL_ING_PORT
------------------

Read only, index = source 0 .. NPORTS (NPORTS = CPU port); a write or an index above NPORTS
answers ``err`` = 1. The answer comes one cycle after the request (the fields are flops; no
slot claim is needed). Layout (``ita_ing_pkg::ing_tbl_port_t``), LSB first:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 15:0
     - ``rows``
     - rows visible to the core side and not yet read (FIFO level and prefetch register)
   * - 31:16
     - ``frames``
     - complete frames waiting: status entries not yet scheduled (FIFO and head register)
   * - 32
     - ``rx_enable``
     - the port's receive enable as driven into the aggregator (1 for the CPU port)
   * - 33
     - ``evt_lost``
     - a drop event of this source found its event FIFO full (sticky until the source's
       reset; 0 for the CPU port)
   * - 127:34
     - reserved
     - zero

Assertions
----------

Concurrent assertions at the end of each module (all run in Verilator with ``--assert``;
Yosys reads the RTL with ``--ignore-assertions``):

* ``ita_ing_wr``: no row, status or event write into a full FIFO; commit and rewind never
  together; a commit always with its status entry; a committed length between 60 and the
  frame's maximum; a frame not discarded that ends on a header beat counted as a runt of 0
  bytes; every frame starts at lane 0.
* ``ita_ing_port``: the effective maximum within 60 .. ``CFG.MAX_FRAME_B``, and its minus-one
  copy in step.
* ``ita_ing_inj``: no overflow drop and no lost event on the inject port; tvalid held until
  tready.
* ``ita_ing_pf``: no more rows taken than held; a held row kept until taken.
* ``ita_ing_pick``: frame queue never written when full; a pick only from a held head;
  status pops only from a valid FIFO output; no pick before ``i_init_done``; per source, no
  row taken beyond the claims and claims within the rows a source can hold.
* ``ita_ing_rdr``: rows taken per source only as held (one from the oldest, two only with the
  second); rows taken equal the slots filled; no row read for an aborted frame; slot 1 of a
  double read never a first row; slot 2 always a full row; the row register stable until the
  packer takes it; queued and stale counts in range; no switch of source in the middle of a
  frame.
* ``ita_ing_pack``, on the core bus: valid/ready stability; every word owned by a frame (a
  word while no frame is open starts one at lane 0); a start in an open frame's word only
  right after that frame's end (shared word); start lane and end byte within the word; error
  marks only with an end, truncation only with the error mark; never two starts or two ends
  in one word; slot 2 only with a short last row in slot 1; the reader's and the packer's
  lane pointers equal; rows in frame order; a flushed word holds no open frame's start; the
  skid entry used only behind a full output register.
* ``ita_ing_evt``: pops one-hot and valid; every event has a reason; the interrupt pulse with
  every event. ``ita_ing_tbl``: a response only for a request, a zero bus between responses.
* ``ita_ing``: packet FIFO pops only from a valid output; one frame queued per cycle; no pick
  from a source in reset.

Verification status
-------------------

Run on this RTL:

* Verilator ``-Wall`` lint and slang on both shipped configurations, clean; Verible format
  check of ``rtl/ing``, clean; ``make elab`` (Yosys structural check of the whole design,
  both configurations), clean.
* ``make test TB=ing CFG="edge lab"`` (the aggregator testbench, written by another engineer
  from this chapter; chapter "Test plan: front end (aggregator and parser)"): all 16 runs
  of that time pass (the test plan lists the runs added since, which CI runs). Its run ``packer`` measures the words per cycle with every source holding frames of
  60 to 300 bytes after the core bus is released: on Edge-switch 645 words, 644 ready cycles
  with two sources waiting or a frame open and none without a word, 224 of 225 starts on the
  lane after the previous end (the first start after the release excluded); on Lab-min 153
  words, 152 such cycles, none without a word, 14 of 15 starts packed.
* ``make test TB=top CFG=edge`` (top level): ``line_rate`` (20,000 64-byte frames on
  eight ports, tvalid held high) and ``line_rate_25g`` deliver every frame, zero drops;
  ``parser_burst`` (FIFOs filled, then released) offers a new packet to the parser in every
  one of 3,200 consecutive cycles. ``make test TB=top CFG="lab edge"``: all 8 runs pass.
* A debug simulation that is not part of the repository exercised, in both
  configurations, 64-byte and mixed frames (60 bytes to the largest frame) at tvalid held
  high, FIFOs filled while the core bus was held not ready and then released (one source and
  several), random core-bus back-pressure, MAC errors, runts, truncation, overflow, inject
  frames with valid and invalid headers, port resets and core resets under traffic, checking
  every frame byte for byte with its metadata and the drop counts; its figures are not quoted
  here, as no make target measures them.

* On the RTL in which a header beat ends an inject frame (a runt of 0 bytes): ``make test
  TB=ing`` in both configurations, 22 of 22 runs pass; no run of that bench sends an inject
  frame that ends on the header's second beat.

Not run: synthesis and timing at 625 MHz (the paths named in "Timing" below are estimates);
coverage.

Timing
------

Not yet synthesized. The longest core paths by construction: in the row reader, the
prefetch valid of the current and next source, the lane-pointer add (3 bits) and the slot-2
decision, then the rows taken per source into the FIFO read enable and the prefetch register
load (about twenty gate levels, with ``o_adv`` of high fanout at its start); in the packer,
the lane pointer add, two lane rotations and the merge into the output slice; in the
scheduler, one add of four small operands per source, then a compare, the 9-way round robin
and the head pop. The source side at 390.625 MHz is one 14-bit add and compare before the
FIFO write.

Known limitations
-----------------

* After a reset of its domain, a MAC port treats the first cycle without tvalid as a frame
  boundary; a MAC that idles inside a frame while the port's reset is released can have the
  rest of that frame taken as a frame.
* The inject port takes the first beat after its reset as the start of a frame.
* A frame aborted by a source reset reaches the buffer manager marked ``err`` without
  ``err_trunc``, so it is counted there as a MAC error.
* A frame is scheduled only after all its rows have crossed, one row per source clock cycle
  after its commit: a long frame waits about one source cycle per row after its last beat.
* One source alone delivers at most one row per core cycle: its consecutive frames whose last
  row is short cost one cycle without a word each, unless its prefetch register is full
  (see "One word per cycle").
* The last partial word of a burst goes out one cycle after the row that ends it.
* The flush is held back by the bus state of the previous cycle (a registered flag): in the
  first cycle of a bus stall a partial word can still be flushed, and the next frame then
  starts at lane 0 (lanes lost, no cycle lost).
* Lab-min's 128-bit core bus carries 80 Gb/s, less than four ports at line rate.
