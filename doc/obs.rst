Observability unit
==================

The observability unit (OBS, ``rtl/obs``) keeps the block's 64-bit counters in SRAM, counts
every class of the event bus without loss at any event rate the units can produce, takes an
atomic snapshot of every counter at one cycle while traffic keeps counting, keeps per-queue
and buffer-wide occupancy watermarks and an eight-bin latency histogram per queue, and serves
all of them through the table-access bus. The capture buffer and the packet tracer are a
separate part of the unit: the capture buffer is described below ("Capture buffer"; table
ids 0x99 to 0x9B, interrupt event IRQ_OBS_CAPTURE; it may request a snapshot, "Snapshot"),
the packet tracer in the chapter "Packet tracer" (0x9C, 0x9D, IRQ_OBS_TRACE).

Function
--------

Twelve counter banks, one per event source, each with its own RAM and update pipeline:

=============== ============== ================================ ==========================
Bank            Event          Index (entries)                  Table
=============== ============== ================================ ==========================
BANK_RX         ``rx``         port incl. CPU (NPORTS + 1)      TBL_OBS_PORT_CNT, dir 0
BANK_TX         ``tx``         port incl. CPU (NPORTS + 1)      TBL_OBS_PORT_CNT, dir 1
BANK_ENQ        ``enq``        global queue id (total queues)   TBL_OBS_Q_CNT, kind 0
BANK_DEQ        ``deq``        global queue id                  TBL_OBS_Q_CNT, kind 1
BANK_QDROP      ``qdrop``      global queue id                  TBL_OBS_Q_CNT, kind 2
BANK_DROP_ING   ``drop_ing``   drop reason (32)                 TBL_OBS_DROP_CNT (sum)
BANK_DROP_CORE  ``drop_core``  drop reason (32)                 TBL_OBS_DROP_CNT (sum)
BANK_MC_COPY    ``mc_copy``    global queue id                  TBL_OBS_MC_CNT, kind 0
BANK_MC_QDROP   ``mc_qdrop``   global queue id                  TBL_OBS_MC_CNT, kind 1
BANK_MC_DROP    ``mc_drop``    drop reason (32)                 TBL_OBS_MC_DROP
BANK_EM         ``em``         ``em_evt_e`` (8)                 TBL_OBS_EM_CNT
BANK_HIST       dequeue        {global queue id, bin} (8 per    TBL_OBS_HIST
                               queue)
=============== ============== ================================ ==========================

Each event adds its packets (one, or the count of a bulk event, below) and its bytes to its
entry. ING and the pipeline may both report a drop in the same cycle, so the drop-reason table
has two banks and a read returns their sum; a read and clear clears both. The replicator's
copy drops (``mc_drop``) are copies, not frames, and have their own table, so that the
drop-reason table keeps counting every discarded frame once. ``tx`` counts the frames a MAC
(or the trap port) took whole, from the dispatcher's transmit records; a frame aborted on
the egress stream is counted once in the drop-reason table instead, as
``DROP_TX_ABORT_BAD`` (sent with the abort) or ``DROP_TX_ABORT_RESET`` (cut or flushed by a
reset of its port clock; 0 bytes), chapter "Packet editor and dispatcher", "Transmit
records".

Every counter entry is ``obs_cnt_t`` (``ita_obs_pkg``), 128 bits, which is also the table data:

========== ============ ==================================================================
Data bits  Field        Meaning
========== ============ ==================================================================
63:0       ``pkts``     packets (frames, copies, maintenance events, histogram entries)
127:64     ``bytes``    bytes counted (sum of the events' bytes); zero in TBL_OBS_EM_CNT and
                        TBL_OBS_HIST, whose events carry no bytes
========== ============ ==================================================================

In TA_RDATA0..3: TA_RDATA0 = packets 31:0, TA_RDATA1 = packets 63:32, TA_RDATA2 = bytes
31:0, TA_RDATA3 = bytes 63:32. The histogram bank and the maintenance bank (TBL_OBS_EM_CNT)
store only the 64-bit count (their RAMs are 64 bits wide) and read bytes as zero.

Init
----

Events are counted from the first cycle after reset, also while the banks initialize their
RAMs (the ingress aggregator counts a MAC frame that arrives before the block's init done as
``DROP_RX_DISABLED``, and a MAC frame can arrive in any cycle). Reset makes every entry of
every bank pending (the copy-pending flags of "Snapshot") and starts each bank's walk over its
entries. While a bank has a pending entry (its init), the first operation on an entry (the
walk's copy, an event or a drain) adds to zero instead of the RAM word and writes both the
counter and the snapshot RAM; later operations find their entry written. The walk claims its
slot as an access does ("Hazards"): the event of that cycle is deferred into its entry's
deferred store, unless that entry already holds a deferred event, when the event takes the
slot and the deferred event along. Each deferral costs the walk at most one cycle, so a bank's
init ends within 2 x DEPTH cycles whatever the event rate, and in DEPTH + 1 cycles without
events. ``o_init_done`` (registered) rises in the second cycle after every bank's init has
ended: DEPTH + 2 cycles of the histogram bank (total queues x 8 entries: 578 cycles on
Edge-switch, 162 on Lab-min, counted from the RTL, not measured), since no dequeue, and so no
histogram event, comes before the block's init done. A table access that arrives before ``o_init_done`` waits for it; a snapshot
request before it is ignored. The histogram edges, the watermarks and the snapshot count and
timestamp are registers with a reset; the watermarks follow the occupancy from the block's
init done on, before which no frame enters the buffer.

Tables
------

OBS owns the table ids 0x90 to 0x9D: the counter, watermark and control tables below (0x90
to 0x98), the capture buffer's (0x99 to 0x9B, "Capture buffer") and the packet tracer's (0x9C,
0x9D, chapter "Packet tracer"). Index layouts (every ``ta_req_t.index`` bit above the
layout must be zero, except SNAP where the table has it):

==================== ==== ============================== ==================================
Table                Id   Index                          Range and meaning
==================== ==== ============================== ==================================
TBL_OBS_PORT_CNT     0x90 ``{snap[16], dir[4],``         dir 0 rx, 1 tx; port 0 to
                          ``port[3:0]}``                 CFG.NPORTS (the CPU port)
TBL_OBS_Q_CNT        0x91 ``{snap[16], kind[8:7],``      kind 0 enqueue, 1 dequeue, 2 drop;
                          ``qid[6:0]}``                  qid below total queues
TBL_OBS_DROP_CNT     0x92 ``{snap[16], reason[4:0]}``    0 to 31, ``drop_reason_e``
TBL_OBS_MC_CNT       0x93 ``{snap[16], kind[8:7],``      kind 0 copy enqueued, 1 copy
                          ``qid[6:0]}``                  dropped for the queue; qid below
                                                         total queues
TBL_OBS_MC_DROP      0x94 ``{snap[16], reason[4:0]}``    0 to 31, ``drop_reason_e`` of the
                                                         replicator's copy drops
TBL_OBS_EM_CNT       0x95 ``{snap[16], event[2:0]}``     0 to 7, ``em_evt_e`` (6 and 7 are
                                                         never counted and read 0)
TBL_OBS_HIST         0x96 ``{snap[16], qid[9:3],``       bin 0 to 7 of queue qid
                          ``bin[2:0]}``
TBL_OBS_WM           0x97 ``{buf[7], qid[6:0]}``         buf 0: queue qid; buf 1 (qid 0):
                                                         the whole buffer
TBL_OBS_CTRL         0x98 ``entry[2:0]``                 0 snapshot, 1 to 7 histogram edges
                                                         E0 to E6
==================== ==== ============================== ==================================

``qid`` is the global queue id, ``port * CFG.NQUEUES + queue``, CPU port included. SNAP is
index bit 16 (``OBS_SNAP_BIT``).

Access rules of the counter tables (0x90 to 0x96):

* Read (``wr = 0``, SNAP 0): the live entry. With ``clr = 1`` the entry is also set to zero in
  the same pipeline pass, so no event is lost or counted twice between the read and the clear.
* Snapshot read (SNAP 1, ``clr = 0``): the entry's value at the cycle of the last snapshot
  (zero before the first snapshot after reset). A snapshot read with ``clr = 1`` is refused.
* A write, a snapshot read with clear, or an index outside the layout or range is answered
  with ``err = 1`` and ``rdata = 0`` the cycle after the request.

TBL_OBS_WM (0x97), watermarks in cells:

========== ============ ===================================================================
Data bits  Field        Meaning
========== ============ ===================================================================
15:0       ``max``      highest occupancy seen since the last clear (or reset) (a queue's
                        saturates at 65,535)
31:16      ``cur``      occupancy now (the value sampled in the cycle of the read)
127:32     zero
========== ============ ===================================================================

A read with ``clr = 1`` returns the entry and sets ``max`` to the current occupancy in the
same cycle, so the next maximum starts from what the queue holds now. A write or an index
outside the layout (qid at or above total queues, or buf 1 with qid not 0) is answered with
``err``. The answer is on ``o_ta_rsp`` two cycles after the request (cycle 2).

TBL_OBS_CTRL (0x98):

=========== ===== ======= ==================================================================
Entry       Bits  Access  Meaning
=========== ===== ======= ==================================================================
0 snapshot  0     R       COPY_BUSY: the background copy of the last snapshot has not yet
                          copied every entry (reads are correct either way, see "Snapshot")
            15:8  R       COUNT: snapshots taken since reset, modulo 256
            63:32 R       TS: the timestamp (``ts_t``) of the snapshot cycle
            W             a write (any data) requests a snapshot
1 to 7      31:0  R/W     histogram bin edge E0 to E6 in core cycles; reset E(i) = 8 << i
                          (8, 16, 32, 64, 128, 256, 512)
=========== ===== ======= ==================================================================

Reads and writes are answered in cycle 2; ``clr`` is ignored. The answer to a write of an
edge carries the edge as written; the answer to the write of entry 0 shows COPY_BUSY 1 and
COUNT and TS of the previous snapshot (the new one is counted in the cycle after its
snapshot cycle). An index bit above bit 2 set is answered with ``err`` (cycle 1).

Event path and its bound
------------------------

Every class except ``drop_ing`` carries at most one event per cycle from one unit
(``cnt_evt_t``): the bank counts one event per cycle, from the first cycle after reset
("Init"), so these classes never lose an event. The units' rates: ``rx``, ``enq``, ``deq``, ``qdrop``, ``mc_copy``, ``mc_qdrop``, ``mc_drop``
and ``em`` at most one per core cycle by construction of their sources (one frame start, one
enqueue, one dequeue, one admission decision, one copy or one maintenance step per cycle);
``tx`` one per cycle (the dispatcher's merge); ``drop_core`` one per cycle (below).

Ingress drops (``drop_ing``). A receive MAC cannot be stalled and a dropped frame can be as
short as one 8-byte beat, so every MAC port can produce one drop event per ``rx_clk`` cycle:
8 x 390.625 MHz = 3,125 million events per second on Edge-switch, five per core cycle, and
four ports on Lab-min, 2.5 per core cycle. No FIFO depth covers that rate at one event per
core cycle. The path is therefore sized in two steps:

1. Per source, the drop event FIFO (dual-clock, 8 entries) is read every core cycle in which
   it holds an event. A source writes at most one event per cycle of its own clock, slower
   than the core clock (390.625 or 200 MHz against 625 MHz), so the FIFO holds at most the
   events of one pointer round trip: 2 synchronizer cycles each way plus the pointer
   registers, at most 7 entries (asserted: an event that finds its FIFO full is an assertion
   failure, and the sticky loss flag of TBL_ING_PORT stays 0). The CPU source's FIFO has 4
   entries: the inject stream is back-pressured while it is full, so none is lost there.
2. In the core clock, each event is added into a counting slot of its source and reason
   (``ita_ing_evt``: one slot per drop reason that the source can have, DROP_RUNT,
   DROP_ING_OVERFLOW and DROP_RX_DISABLED for a MAC port, DROP_RUNT and DROP_INJECT_HEADER for
   the CPU source, so 3 x NPORTS + 2 slots: 26 on Edge-switch, 14 on Lab-min). A round-robin
   arbiter over the non-empty slots sends one slot per cycle as one bulk event
   (``cnt_bulk_evt_t``: reason, packets, bytes) and empties it; an event for the slot arriving
   in that cycle starts the slot again. A non-empty slot is sent within NSLOT - 1 cycles of any
   other slot's grant, and its source adds at most one event per cycle, so a slot never holds
   more than NSLOT events: 26 (Edge-switch), 14 (Lab-min). The bulk event's packet field is 7
   bits (127) and its byte field 21 bits (127 x 16,383), checked at elaboration against NSLOT,
   and a slot overflow is asserted never to happen.

The ingress drop bank adds the bulk event's packets and bytes in one pass (the increment
of its pipeline is up to 22 bits), so ingress drops cost one RMW per cycle whatever the drop
rate. An ingress drop is counted at most NSLOT + 3 core cycles after its FIFO entry becomes
visible in the core domain.

BM and PED share ``drop_core``. BM's admission drops take it first; PED holds its
transmit-disabled drop event while BM's drop is valid (``busy``) and its four-slot event FIFO
then holds further ones, and a discarded frame takes its final read only with room in that
FIFO. Nothing is lost (PED's own assertion: the held event stays valid and stable). The wait
is bounded: BM drops at most one frame per cycle, and only while frames arrive; on Lab-min a
frame of at least 60 bytes takes at least four core words, so BM drops at most one frame
every four cycles and PED waits at most one cycle. On Edge-switch a frame can end in every
core word, so BM can drop in consecutive cycles, but only while the ingress side delivers a
frame per cycle, which it can do only from stored frames: the MAC ports deliver at most 0.63
frames per core cycle (eight ports, one 64-byte frame per eight ``rx_clk`` beats) and the CPU
port 0.04, so a run of consecutive BM drops is at most (F + C) / (1 - 0.67) cycles, F the
frames that the ingress FIFOs can hold (one core row each: 9 x 512 = 4,608) and C the
descriptor credits (32): about 14,100 cycles. The wait is bounded but not short; in that
time the frames of the ports with transmit disabled wait in their read contexts (such a
context asks for no cell read while its final read has no room), and the other ports are not
affected. This bound is derived here, not measured.
The change that removes the wait entirely (PED's drop on its own event class and bank) is
listed in "Known limitations".

Snapshot
--------

One request captures every counter entry of every bank (the twelve banks above, histogram
bins included) at one cycle, while events keep counting at full rate. A request is a write of
TBL_OBS_CTRL entry 0 or a pulse on ``i_snap_req`` (for the capture buffer's counter freeze).
The snapshot cycle is the cycle in which the request reaches the banks (the cycle after the
table-access request pulse, or after the ``i_snap_req`` pulse); every event and access issued
by a bank up to and including that cycle is in the snapshot, every later one is not. An event
is issued by its bank in the cycle in which it is on ``i_evt`` (or deferred then, and counted
as of that cycle). Watermarks are not counters and are not in the snapshot. A request during
init ("Init") is ignored.

Per entry, each bank keeps a copy-pending flag (flops) and a snapshot RAM of its width:

* At the request every flag is set in every bank in the same cycle, and the flags of the
  deferred events that exist at that cycle are marked old (``def_old``, below).
* The first operation of the bank's pipeline on a flagged entry (an event, an access, a drain
  or a copy) clears the flag and writes the entry's value as of the snapshot cycle into the
  snapshot RAM, in S3, beside the normal write back: the value before the operation's
  increment, plus the entry's deferred event if that event is older than the snapshot.
* A background copy in the bank's idle cycles (no access, event or drain) walks the entries
  in order and issues a copy operation (an operation that adds nothing) for each one still
  flagged, so untouched entries are copied too. It takes no slot that anything else wants
  and stalls nothing; under a full-rate event stream on a bank it may not finish, which is
  harmless: a snapshot read of an entry not yet copied is served from the live entry in the
  same way (the read is itself the first operation on the entry).
* A snapshot read is an access operation of the bank (a slot, as for a live read): it
  returns the snapshot value computed in its pass if its entry was still flagged, else the
  snapshot RAM word, read in S3 (when every write of it by an operation ahead is done) and
  returned from the RAM's read register.
* A new request before the copy has finished sets every flag again: the older snapshot is
  replaced by the new one. COPY_BUSY in TBL_OBS_CTRL entry 0 reads 1 while any flag of any
  bank is set; software does not need to wait for it.

Deferred events and the snapshot: an event deferred before or in the snapshot cycle is part
of the snapshot, one deferred later is not; the flag ``def_old`` marks the first kind until
the deferred event is counted. An old deferred event is always counted alone: an event that
arrives on an entry holding one takes its place instead of adding to it (the operation of
that cycle is a drain of the old deferred event, and the event becomes the entry's deferred
event, newer than the snapshot; it is counted as of its cycle, as every deferred event). So
the snapshot value of every operation is either its new value (an operation that counts an
old deferred event, which adds nothing else) or its base (every other operation), and no
second adder is needed. Only an entry still pending copy can hold an old deferred event (the
first operation on an entry after a request takes its deferred event along), so this
happens at most once per entry and request.

Latency histograms and watermarks
---------------------------------

Histogram: for every dequeue (``deq_rsp``, at most one per cycle), latency = ``ts`` (the
control unit's timestamp in the cycle of the dequeue response) minus ``deq_rsp.pkt.ts_enq``,
modulo 2^32, in core cycles. The bin is the number of edges E0..E6 at or below the latency
(0 to 7), so with ascending edges bin 0 is latency below E0, bin i is E(i-1) to E(i) - 1, bin
7 is E6 and above; with edges out of order the rule stays the same. Pipeline: H1 the
subtraction (one 32-bit add), H2 seven 32-bit compares against the edge registers, H3 the
count of the compare bits and the event register; the event enters BANK_HIST (index
``{qid, bin}``, one packet, no bytes) 3 cycles after the dequeue response. One dequeue per
cycle is counted, so the bins follow line rate. An edge write takes effect for dequeues whose
H2 stage is after the write.

Watermarks: the per-queue occupancy in cells (``i_q_cells``, one count per global queue,
from the queue manager) and the buffer-wide used cells (``i_buf_used``, from the buffer
manager) are registered once; each cycle every entry's ``max`` register takes the registered
occupancy when it is larger, from the cycle in which ``i_init_done`` is high on (a unit's
occupancy outputs during its init sweep are not those of traffic: without this gate the
buffer's highest occupancy read 256 cells, the whole Lab-min buffer, before any frame in the
top-level test ``driver``). Each queue's occupancy comes from the queue manager's admission
output (chapter "Queue manager", Occupancy) and is saturated at the field's maximum as it is
registered, so a queue's ``max`` and ``cur`` are exact up to 65,535 and stop there: 65,535
reads as 65,535 cells or more. That happens on the Edge-switch only; a Lab-min queue holds at
most 8,256 cells.
A read (or read and clear) of TBL_OBS_WM takes the entry's registers in the request cycle
(``max`` including the registered occupancy of that cycle, that is the inputs up to the
cycle before the request; ``cur`` the input of the cycle before the request); a clear writes
``max`` with the registered occupancy in that cycle, which wins over the compare of the same
cycle. The answer is on ``o_ta_rsp`` in cycle 2. Registers: total queues + 1 entries of 2 x (CELL_W + 1) bits
(15-bit counts).

Capture buffer
--------------

The capture buffer (``ita_obs_cap``, ``ita_obs_cap_match``, ``ita_obs_cap_store``) records
the first 128 bytes and the metadata of every frame that matches a trigger, Edge-switch
``CFG.CAPTURE`` = 256 entries, Lab-min 16. It evaluates every frame, one per cycle at line
rate; it never stalls or drops a frame and never back-pressures a unit.

Where the data comes from
~~~~~~~~~~~~~~~~~~~~~~~~~

The buffer manager writes a frame's cells as its words arrive and joins the frame with its
descriptor at the frame's end (chapter "Buffer manager", join). The parser passes a word on
one cycle after taking it and issues the parse result at least 8 cycles after the frame's
first word, and the resolver adds 11 (chapter "Action resolver"), so a short frame's words
have passed the buffer manager before its descriptor arrives. The bytes therefore have to be
written before the frame is known to match, and the capture buffer decides at the join:

* **Field match at the parse result.** For every parse result (``res_vld``, PRS to RSV) the
  parse-side fields of every trigger word are compared (P1, registered); in P2 one bit per
  trigger word, the port the frame acts as and the low 8 bits of its ingress timestamp are
  written into the *frame ring* (field half). No parsed field is delayed.
* **Bytes from the realigned word stream.** The buffer manager's aligner hands the writer one
  cell word per cycle, byte 0 of the frame in byte 0 of its first cell word (tap
  ``o_cap_tap`` / ``o_cap_data`` of ``ita_bm``). At each frame's first cell word (registered,
  A1) the capture buffer takes the lowest free *record slot* of its byte RAM, notes it in the
  frame ring (slot half) and writes the frame's first 128 / core-bytes cell words into it
  (Edge-switch 2, Lab-min 8), one per cycle as they pass. A slot holds 128 bytes. Every
  frame takes a slot, whether it can match or not, and holds it to its join.
* **Frame ring.** The frame ring holds every frame, in frame order, from its parse result or
  its first cell word (whichever comes first) to its join: ``DESC_CREDITS`` = 32 entries,
  since a frame holds a parser credit from its first word to its join (asserted never full).
* **Decision match at the join.** The tap also shows each join of the buffer manager (the
  cycle in which a frame record and its descriptor leave their FIFOs, in frame order) with
  the descriptor, the counted length and the frame's error and exhaustion marks. One cycle
  later (J1) the ring's head is the joined frame (frames reach the parser, the aligner and the
  join in one order; asserted by the port and timestamp bits of the field half, which must
  equal the descriptor's); the decision fields are compared, and the frame is committed or
  its slot (if it still has one) returned.

Slots are *indirect*: the byte RAM has ``CFG.CAPTURE`` + ``S`` slots, ``S`` the spare slots,
and a map gives each entry its slot. A commit writes the entry's metadata, points the entry
at the frame's slot and returns the slot the entry held before; a frame that does not match
returns its own slot at J1. So the bytes of a frame that does not match are written only
into a spare slot, which is reused, and never into an entry. One slot returns per cycle (at
J1) and one is taken; the free spare slots are a vector of flags, the lowest free one taken
first.

How many spare slots. A frame holds a slot from its first cell word to its join. Every such
frame is in the frame ring, and the ring holds at most ``DESC_CREDITS`` frames: a frame holds
a parser credit from its first word on the core bus (before its first cell word) to its
join, where the buffer manager returns the credit (chapter "Buffer manager", join). So when a
frame's first cell word takes a slot, at most ``DESC_CREDITS`` - 1 other frames hold one
(asserted at every first cell word: the ring is not full). With ``S`` = ``DESC_CREDITS`` =
32 spare slots in both configurations, a free slot is always there, every frame has its
bytes in a slot at its join, and a matching frame is always recorded (unless STOPPED). The
bound counts frames, not cycles: how long the join waits (the replicator's frame FIFO, the
walk queue, chapter "Buffer manager") does not matter, since a waiting join holds the
credits of the frames behind it and the parser issues no result without a credit. NOREC_SLOT
(status below) is kept and can only stay 0 (asserted: a frame's first cell word finds a free
slot, every joined frame has its slot, no matching frame lacks one). A change of EN, WORD_EN
or a trigger word while frames are in flight changes which words match (below), never
whether a frame has its slot.

Trigger
~~~~~~~

``cap_trig_words(CFG)`` trigger words (Edge-switch 4, Lab-min 2). Each word has a match value
and a mask of the same layout; a field matches when ``(value ^ match) & mask`` is zero, so a
mask of zero matches every frame. A word matches when every field matches; a frame matches
when an enabled word (CTRL WORD_EN) matches. Fields and where they are taken:

================ ======= =================================================================
Field            Bits    Source
================ ======= =================================================================
SRC_PORT         4       descriptor ``src_port`` (the port a pipeline-inject frame acts as)
DST_PORT         4       descriptor ``dst_port`` (meaningful with ACT_FORWARD)
GROUP            10      descriptor ``group`` (meaningful with ACT_GROUP)
ACTION           2       descriptor ``action`` (``action_e``)
DROP             6       drop reason at the join: DROP_OVERSIZE (error mark, truncated),
                         DROP_MAC_ERROR (error mark), the descriptor's ``drop_reason`` for
                         ACT_DROP, DROP_BUF_EXHAUSTED (cells ran out), else DROP_NONE; the
                         precedence of the join. Drops decided after the join (admission,
                         no descriptor) are not known: such a frame matches DROP_NONE
TRAP             4       descriptor ``trap_reason``
VID              12      descriptor ``vid`` (ingress VLAN)
IP_PROTO         8       parse result ``ip_proto``
L4_SPORT         16      parse result ``l4_sport``
L4_DPORT         16      parse result ``l4_dport``
PRESENT          12      parse result ``present`` (``hdr_bit_e``: ETH 0, VLAN0 1, VLAN1 2,
                         MPLS0 3, MPLS1 4, IPV4 5, IPV6 6, EXT0 7, EXT1 8, TCP 9, UDP 10,
                         PAYLOAD 11), e.g. mask bit HDR_IPV6
MAC_DA, MAC_SA   48 each parse result ``mac_da``, ``mac_sa``
IP_SRC, IP_DST   128     parse result ``ip_src``, ``ip_dst`` (IPv4 in bits 31:0, upper zero)
================ ======= =================================================================

Record
~~~~~~

Per committed frame: the metadata entry (TBL_OBS_CAP_META) and the slot's bytes
(TBL_OBS_CAP_BYTES). The record's byte count is the frame's counted length, at most 128;
bytes at or past it read as zero. Metadata (128 bits):

======== =========== =====================================================================
Bits     Field       Meaning
======== =========== =====================================================================
31:0     TS          the descriptor's ingress timestamp (``ts``)
47:32    TRACE_ID    the descriptor's ``trace_id``
63:48    SEQ         number of the frame among the matching frames since the last CLEAR,
                     from 0, modulo 2^16 (a gap shows matching frames not recorded)
67:64    SRC_PORT    as in the trigger
81:68    LEN         descriptor ``len`` (bytes)
89:82    CAP_LEN     bytes recorded, min(counted length, 128)
91:90    ACTION      as in the trigger: 0 forward, 1 group, 2 drop
95:92    DST_PORT
105:96   GROUP
111:106  DROP        the drop reason at the join, as in the trigger
115:112  TRAP
119:116  WORDS       the trigger words that matched (bit w: word w)
120      TRACE       the descriptor's ``trace`` flag
126:121  zero
127      VALID       the entry holds a record (written since the last CLEAR)
======== =========== =====================================================================

An entry not written since the last CLEAR (or reset) reads all zero, metadata and bytes.

Tables
~~~~~~

Reads of every capture table are served in a fixed number of cycles, also while frames are
recorded (the record RAMs' read ports serve only table access): the answer is on
``o_ta_rsp`` in cycle 3 after the request, also an error answer. ``clr`` is ignored.

TBL_OBS_CAP_CFG (0x99), index ``entry[5:0]``:

============ ======= ====== ================================================================
Entry        Bits    Access Meaning
============ ======= ====== ================================================================
0 CTRL       0       R/W    EN: armed (frames are evaluated while EN is 1)
             1       R/W    WRAP: 0 one-shot (stop when every entry is written), 1 wrap
                            (overwrite the oldest)
             2       R/W    FREEZE: request the counter snapshot at the trigger
             7:4     R/W    WORD_EN: trigger words in use (bits at or above
                            ``cap_trig_words(CFG)`` read 0)
             8       W      CLEAR: with the write, clear the status (below), every entry's
                            VALID, TRIGGERED and the write pointer; reads 0
1 STATUS     15:0    R      WPTR: the entry the next record goes to
             16      R      WRAPPED: wrap mode has overwritten entries (the oldest entry is
                            WPTR)
             17      R      STOPPED: one-shot mode has written every entry
             18      R      TRIGGERED: a frame has matched since the last CLEAR
             19      R      ARMED: EN and not STOPPED
             63:32   R      WRITTEN: records written since the last CLEAR, modulo 2^32
             95:64   R      MATCHED: frames matched since the last CLEAR, modulo 2^32
             111:96  R      NOREC_FULL: matched while STOPPED (saturates at 0xFFFF)
             127:112 R      NOREC_SLOT: matched without a slot (saturates at 0xFFFF);
                            always 0, every frame has a slot ("How many spare slots")
2 CAPS       15:0    R      ``CFG.CAPTURE``
             19:16   R      trigger words
             31:24   R      spare slots ``S`` (``DESC_CREDITS``, 32)
16 + 8w + p  127:0   R/W    trigger word w, part p: 0 value of the small fields, 1 their
                            mask, 2 MAC value, 3 MAC mask, 4 IP_SRC value, 5 IP_SRC mask,
                            6 IP_DST value, 7 IP_DST mask (w below the trigger words)
============ ======= ====== ================================================================

Small fields (parts 0 and 1): bits 3:0 SRC_PORT, 7:4 DST_PORT, 17:8 GROUP, 19:18 ACTION,
25:20 DROP, 29:26 TRAP, 41:30 VID, 49:42 IP_PROTO, 65:50 L4_SPORT, 81:66 L4_DPORT, 93:82
PRESENT, 127:94 zero (written bits ignored). MAC parts: bits 47:0 MAC_DA, 95:48 MAC_SA,
127:96 zero. IP parts: the 128-bit address. Reset: every register 0 (disarmed, one-shot, no
word enabled).

A write to entry 0 answers with the entry as written (CLEAR reads 0); a write to STATUS or
CAPS, an index outside the table or a trigger word at or above the trigger words is answered
with ``err``.

TBL_OBS_CAP_META (0x9A), index ``entry`` (below ``CFG.CAPTURE``): the metadata above; read
only.

TBL_OBS_CAP_BYTES (0x9B), index ``{entry, chunk[2:0]}``: bytes ``16*chunk`` to
``16*chunk + 15`` of the entry's record, byte ``16*chunk + i`` in data bits ``8*i+7 : 8*i``
(127:0); read only.

A write to 0x9A or 0x9B, or an entry at or above ``CFG.CAPTURE``, is answered with ``err``.

Modes, arming and clear
~~~~~~~~~~~~~~~~~~~~~~~

While ARMED, each frame at J1 is evaluated: a matching frame increments MATCHED and takes the
SEQ of the old count; it is written to entry WPTR, and WPTR and WRITTEN advance (WPTR from
``CFG.CAPTURE`` - 1 to 0). In one-shot mode the commit that writes the last entry sets
STOPPED; later matching frames count in NOREC_FULL. In wrap mode that commit sets WRAPPED and
recording goes on over the oldest entries. A matching frame without a slot would count in
NOREC_SLOT and not be written; the spare slots rule that out. While EN is 0 no frame is
evaluated or counted. To re-arm after a one-shot capture, write CTRL with EN 1 and CLEAR 1.
Changing the trigger words while armed takes effect from the next frame at P1 and the next
join; a frame in between may be evaluated with the old parse-side and the new decision-side
values.

Counter freeze
~~~~~~~~~~~~~~

With FREEZE set, the first matching frame after a CLEAR (TRIGGERED going to 1) requests the
counter snapshot of this unit (the path of ``i_snap_req``, "Snapshot"). The request is in
J1, so the snapshot cycle is two cycles after the frame's join in the buffer manager: the
snapshot holds every event issued up to that cycle, which includes the trigger frame's
receive count and, when the join drops the frame, its drop count (a join drop is counted one
cycle after the join), and never the frame's admission decision, enqueue or any later event
(the enqueue stage decides three cycles after the join at the earliest). Software reads the
snapshot copies (index bit SNAP) while the live counters go on counting; a later snapshot
request (a write of TBL_OBS_CTRL entry 0) replaces them.

Interrupt
~~~~~~~~~

A one-cycle pulse on IRQ_OBS_CAPTURE (``irq_bit_e``, into the control unit's interrupt status
of OBS) in the cycle after J1 of the first matching frame after a CLEAR, and of the commit that
sets STOPPED in one-shot mode (one pulse if both fall on one frame).

Latency and rates
~~~~~~~~~~~~~~~~~

* Parse result to the frame ring's field half: 2 cycles (P1 compare, P2 write); first cell
  word to the slot half: 1 cycle (A1). Join to commit: 1 cycle (J1); the entry reads as
  written from the cycle after J1.
* Rates: one parse result, one cell word and one join per cycle; back-to-back
  frames of any length are evaluated and recorded, one commit per cycle. The byte RAM takes
  one write per cycle (the cell word); its read port and the metadata RAM's read port serve
  only table access.
* A table access that reads an entry committed in the same cycle gets the entry as before the
  commit; in wrap mode a byte read of an entry being overwritten returns the old or the new
  record (compare SEQ before and after).

RAMs and registers
~~~~~~~~~~~~~~~~~~

============== ============================== ========================== ===================
Array          Edge-switch                    Lab-min                    Wrapper
============== ============================== ========================== ===================
record bytes   512 x 576 (288 slots x 2)      128 x 384 (48 slots x 8)   ``ita_ram_1r1w``
metadata       128 x 256                      128 x 32 (16 used)         ``ita_ram_1r1w``
free slots     288 flags                      48 flags                   registers
entry map      256 x 9 flops                  16 x 6 flops               registers
VALID          256 flops                      16 flops                   registers
trigger words  4 x 2 x 446 flops              2 x 2 x 446 flops          registers
frame ring     32 x 26 flops                  32 x 21 flops              registers
============== ============================== ========================== ===================

Assertions
~~~~~~~~~~

The frame ring never overflows at a parse result or a first cell word; at every join the ring
holds both halves of the frame and its port and timestamp bits equal the descriptor's
(alignment); a frame's first cell word finds a free slot, every joined frame has its slot,
and a matching frame is never without one (NOREC_SLOT stays 0); a commit only for a frame
with a slot, to an entry in range; the write pointer moves on after each commit, and before
wrap mode has wrapped no entry is written twice (WRITTEN equals WPTR at each commit); no
commit while STOPPED; a slot returned is not free; free spare slots plus slots held by
frames in the ring equal ``S`` (no slot lost or duplicated); the response bus is zero
outside a response; a joined descriptor's action is an ``action_e`` value and its port,
timestamp and length are known.

Modules
-------

================= =========================================================================
Module            Function
================= =========================================================================
ita_obs           request decode, access control, the banks' result registers and their
                  sum, answer, init done, snapshot request, banks, histogram front end,
                  watermarks, control table
ita_obs_cnt_bank  one bank: RAM, slot selection, deferred events, update pipeline with
                  forwarding, snapshot flags, snapshot RAM, background copy and init
ita_obs_hist      latency and bin of each dequeue (H1 to H3)
ita_obs_wm        per-queue and buffer-wide watermark registers and their table
ita_obs_pkg       ``obs_cnt_t``, ``obs_evt_t``, index layouts, banks, CLAIM_WAIT, edges;
                  capture layouts (``cap_trig_t``, ``cap_meta_t``, ``cap_status_t``),
                  ``cap_trig_words``, ``cap_spare``, ``cap_words``
ita_obs_cap       capture buffer: control, status and trigger registers, commit at J1,
                  freeze request, interrupt, its three tables
ita_obs_cap_match capture trigger: parse-side compare (P1), join register, decision-side
                  compare (J1)
ita_obs_cap_store capture records: frame ring, free spare slots, entry map,
                  VALID bits, byte and metadata RAMs and their reads
ita_obs_trace     packet tracer: input register, record RAM in slot or stage banks, its tables (chapter
                  "Packet tracer")
ita_ing_evt       (ING) counting slots of the ingress drops and their bulk-event merge
================= =========================================================================

Interfaces
----------

============= ===== ====================================================================
Signal        Dir   Description
============= ===== ====================================================================
i_clk         in    core clock
i_rst_n       in    synchronous reset of the core domain
i_evt         in    ``evt_bus_t``: eleven classes; ``drop_ing`` is a ``cnt_bulk_evt_t``
i_ts          in    ``ts_t`` timestamp of the control unit
i_deq_rsp     in    ``deq_rsp_t`` of the queue manager (histogram)
i_q_cells     in    occupancy in cells per global queue, CELL_W + 1 bits each (from QM)
i_buf_used    in    used cells of the whole buffer, CELL_W + 1 bits (from BM)
i_snap_req    in    snapshot request pulse from outside the unit, 0 when unused (the
                    capture buffer's freeze request joins it inside)
i_res_vld     in    parse result valid (PRS to RSV), capture trigger
i_res         in    ``parse_result_t``
i_cap_tap     in    ``cap_tap_t`` of BM: cell word taken (``wvld``, ``wfirst``) and join
                    (``joined``, descriptor, counted length, error and exhaustion marks)
i_cap_data    in    the cell word, CFG.CORE_W bits
o_irq_capture out   IRQ_OBS_CAPTURE event pulse
i_trc         in    ``trc_bus_t``: the packet-trace taps of the stages (chapter "Packet
                    tracer")
o_irq_trace   out   IRQ_OBS_TRACE event pulse
i_init_done   in    every unit's init sweep done (the top's AND); watermarks start with it
i_ta_req      in    ``ta_req_t`` from CTL
o_ta_rsp      out   ``ta_rsp_t``, zero outside its one-cycle pulse
o_init_done   out   every bank's init ended (level, "Init")
============= ===== ====================================================================

``cnt_bulk_evt_t`` (``ita_pkg``): ``vld``, ``idx`` (drop reason), ``pkts`` (7 bits, 1 or
more when valid), ``bytes`` (21 bits).

Pipeline and latency
--------------------

Each bank has a four-stage update pipeline:

===== ===================================================================================
Stage Work
===== ===================================================================================
S0    slot selection (access, event, drain of a deferred event, or background copy) and
      RAM read issue; copy-pending and old-deferred flags looked up
S1    RAM data (zero for an entry's first operation after reset, "Init"); forwarding of
      the entry written in the previous cycle; increments: the event's packets and bytes
      plus the entry's deferred event if the operation takes it
S2    low 32-bit halves of the new value, carries registered; the low halves of the base
      registered beside them (the snapshot value)
S3    high 32-bit halves + carry; write back (zero for a clear); snapshot RAM write of an
      entry copied (the new value after an old deferred event, else the base); the access
      result goes to the unit's operand register, or for a snapshot access of an entry no
      longer flagged the snapshot RAM is read (its read register holds the result in the
      next cycle)
===== ===================================================================================

Access latency without events, in core cycles from the request pulse (cycle 0): cycle 1 the
bank issues the access (S0), cycles 2 to 4 S1 to S3, cycle 5 the unit's operand registers
hold the banks' S3 values (the snapshot RAM word of a snapshot access of a copied entry is
on the bank's output in cycle 5 and replaces the value for cycle 6), cycle 6 the engine has
collected every bank's result, cycle 7 the low halves of the sum, cycle 8 the answer on
``o_ta_rsp``. The banks have no result register of their own: one access is in progress at
a time and every bank of it issues in the same cycle, so the unit follows that cycle and
takes the values itself (one operand register for the ingress drop bank or the single bank,
one for the pipeline drop bank). Snapshot reads take the same path and time. An error
answer is on ``o_ta_rsp`` in cycle 1; every answer of TBL_OBS_WM and TBL_OBS_CTRL in
cycle 2.

Access latency under events, any event rate up to one per cycle on every source: an access
issues at the latest in cycle 17 + V + O and is answered at the latest in cycle 24 + V + O,
where V is the number of deferred events in its bank (or in its two banks for the
drop-reason table) when it claims, and O the number of those that are older than a snapshot
request: each such entry can refuse the claim twice, once when its old deferred event is
replaced by the event of that cycle and once when that event is taken along. O is 0 without
snapshot requests and at most V when the claim starts; a snapshot request while the access
waits can make the remaining deferred events old again and adds at most V (a write of
TBL_OBS_CTRL replaces the access, so only ``i_snap_req`` and the capture buffer's freeze can
fall there). V is at most the bank depth; the figures for O = 0:

==================== ====================== ======================
Table                Edge-switch            Lab-min
==================== ====================== ======================
TBL_OBS_PORT_CNT     24 + 9 = 33 cycles     24 + 5 = 29 cycles
TBL_OBS_Q_CNT        24 + 72 = 96 cycles    24 + 20 = 44 cycles
TBL_OBS_DROP_CNT     24 + 64 = 88 cycles    24 + 64 = 88 cycles
TBL_OBS_MC_CNT       24 + 72 = 96 cycles    24 + 20 = 44 cycles
TBL_OBS_MC_DROP      24 + 32 = 56 cycles    24 + 32 = 56 cycles
TBL_OBS_EM_CNT       24 + 8 = 32 cycles     24 + 8 = 32 cycles
TBL_OBS_HIST         24 + 576 = 600 cycles  24 + 160 = 184 cycles
==================== ====================== ======================

With O = V the figures grow by V (TBL_OBS_HIST: 24 + 2 x 576 = 1,176 cycles on
Edge-switch, 344 on Lab-min). Every figure is below the default TA_TIMEOUT (4,096 cycles). The
background copy uses only cycles with neither event, access nor drain, so it does not change
these bounds.

RAMs
----

Per bank one ``ita_ram_1r1w`` for the counters, one for the snapshot (same width and depth)
and one for the deferred events, beside three flags per entry in flops (deferred, old
deferred, copy pending). The deferred-event store keeps what an event of the bank can carry:
the bytes (``LEN_W`` bits, 14) where the bank counts bytes and the packets only in the
ingress drop bank (7 + 21 bits); every other event is one packet, and the maintenance and
histogram banks, whose events are one packet without bytes, have no store (the flag is the
deferred event):

=============== ======================= ======================= ========================
Bank            Edge-switch (W x D)     Lab-min (W x D)         Access rate
=============== ======================= ======================= ========================
RX, TX          128 x 32 each (9 used)  128 x 32 each (5 used)  1 read + 1 write / cycle
ENQ, DEQ,       128 x 72 each           128 x 20 each           1 read + 1 write / cycle
QDROP, MC_COPY,
MC_QDROP
DROP_ING,       128 x 32 each           128 x 32 each           1 read + 1 write / cycle
DROP_CORE,
MC_DROP
EM              64 x 32 (8 used)        64 x 32 (8 used)        1 read + 1 write / cycle
HIST            64 x 576                64 x 160                1 read + 1 write / cycle
=============== ======================= ======================= ========================

The snapshot RAMs double these figures. A counter or snapshot RAM has at least 32 words
(``ita_obs_pkg::CNT_RAM_MIN_D``) even where its bank has fewer entries (the port banks and
the maintenance bank): the RAM map keeps an array of fewer than 16 words in flops and an
array of 16 words of 128 bits too, where each bit takes a flip-flop, a share of the write
decoder and of the read multiplexer, while at 32 words the same array is three
register-file tiles of 32 x 46 (two for 64 bits). The words past the bank's entries are never
addressed; the init walk visits only the entries. The capture metadata RAM follows the same rule
(below). This costs placement area (each tile with its halo is larger than the few words of
flops it replaces) for fewer cells (figures under "Size").

The RAM contents are never trusted: an entry's first operation after reset writes its
counter and snapshot words without using what the RAM returns ("Init"), and the reset
clears the flags (a deferred count is read only under its flag).

Hazards and how they are resolved
---------------------------------

* Read-modify-write on one entry by consecutive operations. The RAM returns the old word for
  a read of the address written in the same cycle, and an operation writes back three
  cycles after its read, so the RAM data of an operation misses up to three predecessors.
  Their values are forwarded: in S1 the entry written in the previous cycle; in S2 the low
  halves of the operation one ahead or of the one two ahead (just written); in S2 the high
  halves of the one two ahead; in S3 the high halves of the one one ahead (just written). The
  most recent match wins, and the low and high halves always come from the same predecessor.
  The snapshot value uses the same forwarded base.
* Read and clear against concurrent events: the access is one operation of the same
  pipeline; it takes the forwarded value, reports it, and writes zero.
* Slots and deferral. An event takes the RAM read port in its cycle. An access takes a cycle
  without an event; once it has waited CLAIM_WAIT (16) cycles it claims a cycle with an
  event, and that event is deferred into the bank's per-entry deferred store; every later
  operation on that entry takes it along, a drain counts it alone in a cycle with nothing
  else. A cycle whose event finds its entry flagged is never claimed, so an entry never holds
  two deferred events and an access waits at most V + O cycles after it claims (above).
  During init the walk's copy claims every cycle in the same way ("Init").
* An event on an entry whose deferred event is older than the snapshot: the deferred event
  is drained in that cycle and the event is written into the store in its place. The store
  is read (the old event, for the drain) and written (the new one) at the same address in
  that cycle; the RAM returns the old word.
* Snapshot and in-flight operations: operations issued up to the snapshot cycle are in the
  pipeline's forwarding, so the first later operation on an entry sees them in its base.
* Snapshot and deferred events: ``def_old`` (above); a deferral in the snapshot cycle itself
  is marked old, one later is not.
* Snapshot RAM read against its write: a snapshot access reads the snapshot RAM in its own
  S3. The operations ahead of it wrote in earlier cycles, and the access itself writes no
  snapshot word (its entry is no longer flagged), so the word read is never one written in
  the cycle of the read: no forwarding.
* Two drop sources in one cycle: separate banks, summed at read.
* A new request while one is in progress replaces it; the unit follows only the issue of the
  access in progress (a new request, an error answer or a fixed-latency answer clears it), so
  results of the old one are not collected.
* Init against events: an event on an entry not yet written adds to zero and writes the
  entry, and the walk passes that entry over (it is no longer pending); an event deferred
  by the walk's claim is counted by the next operation on its entry or by a drain after
  init, like a deferred event of an access.
* Power-up: the RAM enables are gated by the reset.

Assertions
----------

* ``ita_obs_cnt_bank``: every counted event is issued in its cycle or deferred; a deferral
  never overwrites a deferred event; every operation on a flagged entry takes its deferred
  event; only an access or the init walk defers an event; an event replaces only the old
  deferred event of an entry pending copy, with the drain of that event in its cycle; an
  operation that counts an old deferred event adds nothing else; every operation on a
  copy-pending entry copies it; during init an entry's first operation adds to zero and no
  operation on that entry is ahead of it in the pipeline, and no access, snapshot request or
  old deferred event occurs; init ends within 2 x DEPTH + 2 cycles (a simulation-only
  count); event, access, drain and copy indices are in range; an access issues only when
  the bank is ready.
* ``ita_obs``: pending banks are within the banks of the access; both drop banks issue an
  access in the same cycle; every bank of the access is in S3 and done in the cycles the
  unit expects; an access issues once; results are collected only after every bank has
  issued; the response bus is zero outside a response; a request is a one-cycle pulse.
* ``ita_ing_evt``: no counting slot overflows; every event popped is counted in a slot; the
  bulk event's packet count is not zero; the reason is an ingress reason.
* ``ita_ing_port``: no drop event finds its FIFO full.

Size per configuration
----------------------

This revision's RTL (the flow's synthesis statistics; cells with RAM macros, area in um2 of
cells and macros without halo): Lab-min, in ``make synth-lab`` (each unit its own module),
112,473 cells, 16,011 flip-flops, 98 macros, 28,443.4 um2; Edge-switch, in ``make synth``
(the unit in its own flow run), 217,154 cells, 28,351 flip-flops, 155 macros, 55,416.0 um2.
The tracer keeps slot banks on the Edge-switch and stage banks on Lab-min ("Packet tracer",
Record RAM); counter, snapshot and capture metadata RAMs of at least 32 words are
register-file tiles.

The specification's limit for a Lab-min unit laid out alone is 60,000 cells after synthesis
(40,000 aimed at; chapter "Implementation: synthesis, timing and layout"): OBS is past it by
52,473 cells. Where the cells are, from a synthesis of an earlier RTL of the unit to generic
gates that keeps each gate's source line (run outside the make targets; shares of that
netlist's gates, not flow cells): the twelve counter banks with their snapshot-copy flags
about 55 %, the capture buffer about 16 %, the unit's access path, result registers and sums
about 9 %, the watermarks about 6 %, the tracer about 6 %, the histogram front end about 2 %,
gates without a source line about 5 %. None of these figures has a timing figure.

Known limitations
-----------------

* Access latency under load: bounded, up to 24 + V + O cycles rather than 8.
* The shared ``drop_core`` path makes PED's transmit-disabled drop wait up to about 14,100
  cycles on Edge-switch under a sustained BM drop storm (bounded, no loss). Giving PED's drops
  their own event class and bank removes the wait; that needs a change of ``evt_bus_t`` and of
  the BM and PED units.
* A snapshot costs one snapshot RAM per bank and the flags; COPY_BUSY can stay 1 under a
  full-rate event stream on a bank (reads are correct meanwhile).
* The deferred-event stores and the flag look-ups in S0 have been synthesized with the unit
  (Lab-min, chapter "Implementation: synthesis, timing and layout") but not timed.
* An event with an index outside its bank is not counted (asserted, never expected).
* Counter width: 64 bits; they wrap after 2^64.
* Capture buffer: the drop reason of the trigger and record is the one known at BM's join;
  a frame dropped later (admission, no descriptor, replicator) matches DROP_NONE.
* Capture buffer: the spare slots cost byte RAM (Lab-min 48 slots for 16 entries, Edge-switch
  288 for 256): the bytes must be written before the frame is known to match, because a short
  frame's words pass BM before its descriptor, and every frame in flight keeps its slot to
  its join so that a matching frame always has one.
* Capture buffer: the trigger compares (P1, up to 404 masked bits per word in one cycle) and
  the J1 commit path have not been synthesized or timed.
* The packet tracer is described in its own chapter.

What was run
------------

On the RTL of this chapter (Verilator 5.052, random initial state, assertions on):

* Lint: Verilator ``--lint-only -Wall`` with ``lint/verilator.vlt`` and slang on
  ``ita_esw_edge`` and ``ita_esw_lab``: clean; Verible's format check on every file of
  ``rtl/obs`` and on ``rtl/ing/ita_ing_evt.sv``: clean. ``make elab`` (both configurations):
  passes.
* The project's unit bench (``make test TB=obs``), written from the earlier counter-engine
  chapter: every run fails in both configurations, for four reasons of that chapter that
  this one changes, none of them a miscount: the bench drives ``drop_ing`` with a
  ``cnt_evt_t`` value (now a ``cnt_bulk_evt_t``, so its bits land in the wrong fields), it
  expects the init sweep to last the old deepest bank (now the histogram bank), index bit
  16 to be refused (now SNAP) and ids 0x93 to 0x98 to be unowned. With those four points
  changed in a copy of the bench (outside the project), the nine runs of ``tb.mk`` pass in
  both configurations (18 of 18).
* Development tests on that copy (outside the project, not in the test suite):
  a snapshot test (events on every source at up to one per cycle, bulk ingress drops of 1
  to 127 frames and up to 21-bit bytes, snapshot requests, among them requests replaced a
  few cycles later and requests right after live reads that claimed slots under full load,
  so that deferred events older than the snapshot exist; every snapshot entry of the
  port, queue and drop-reason tables read twice and compared with the model's totals at the
  snapshot cycle; COUNT; COPY_BUSY on the idle engine): Lab-min seeds 1 to 3 and Edge-switch
  seed 7, 30 and 20 rounds, no error (and five and three seeds without the rounds that force
  old deferred events, no error); and a test of the new classes (replicator copies,
  copy drops, maintenance events, histogram bins with programmed edges including latencies
  that wrap, watermarks of every queue and of the buffer with read and clear, the control
  table's edges and error answers, snapshot reads of the new tables): both configurations,
  no error. Three faults planted one at a time in copies of the RTL (deliberate test faults:
  the old deferred event left out of the snapshot value, the snapshot RAM forwarding
  removed, the copy-pending flags not set by a request) were each found by the snapshot
  test (the second on one of two seeds only). The snapshot RAM is now read in S3, where
  nothing is forwarded; a copy with that read moved back to S2 without forwarding (a
  deliberate test fault) passed both Lab-min snapshot runs (``snapshot``, ``snapshot2``),
  so the S3 read's ordering rests on the reasoning above, not on a test.
* The top-level test ``driver`` (``make test TB=top``, run ``driver``, chapter "Registers")
  reads every port, queue and drop counter, the snapshot, the histogram bins and the
  watermarks of Lab-min through the C driver, against the reference model: passes. On
  Edge-switch the run did not end within the run script's wall-clock limit (900 s) on a
  loaded machine; run by hand without the limit (on an earlier build, before the watermark
  gate and the watermark checks), its own checks passed but the log holds assertion
  failures of the prefix-match engine and of the dispatcher, so it counts as failed. The other
  top-level runs of ``make test TB=top CFG=lab`` that pass before this chapter's RTL still
  pass; the runs that fail do so on units outside this chapter (the README's known issues).
* The ingress aggregator's bench (``make test TB=ing``) connects ``o_evt_drop_ing`` to a
  ``cnt_evt_t`` and counts one frame per event; with that signal a ``cnt_bulk_evt_t`` and the
  count taken from ``pkts`` in a copy of the bench (outside the project), its storm of
  one-beat runts with tvalid held high on three ports (4,500 runts in 2,404 core cycles,
  Lab-min) counts every runt, packets and bytes, and no ``evt_lost`` flag is set; the run
  ``tbl`` of that bench still fails, because it requires the old loss (fewer events than
  runts and the flags set). The other ten runs pass (Lab-min).
* A development top-level test (outside the project): one-beat runt frames (4 to 8 bytes)
  with tvalid held high on every MAC port, one good frame every 200 (Lab-min, 12,000 frames
  in all): the 11,940 runts counted exactly as DROP_RUNT, every counter equal to the model's
  (strict), no assertion failed.
* Not run: formal proofs, coverage, synthesis and timing of the new logic (the second adder
  pair in S2, the flag look-ups in S0, the 36-input arbiter of the ingress counting slots).

Counter banks as described now (the banks' results taken by the unit's operand registers,
no access tag in the banks, deferred-event stores of the bank's event width, an old deferred
event drained alone and replaced by the event of its cycle), what was run on this RTL
(Verilator 5.052, random initial state, assertions on):

* Lint: ``make lint`` (Verilator ``-Wall`` and slang on both configurations, Verible's format
  check): clean for ``rtl/obs``; ``make elab`` (both configurations): passes.
* The unit bench (``make test TB=obs``, both configurations): 38 of 38 runs pass, among them
  ``snapshot`` and ``snapshot2``, whose reads of entries that may hold a deferred event older
  than the snapshot now go through the replacement of that event, and ``deferred``,
  ``deferred2`` and ``worst_latency`` (exact issue cycles and the 24 + V bound, without
  snapshot requests). No bench run measures the 24 + V + O bound with old deferred events;
  it rests on the reasoning under "Access latency under events".
* Top-level runs of Lab-min ``counters``, ``driver``, ``interrupts`` and ``random_unicast``
  (``make test TB=top CFG=lab``, those runs): pass. The other top-level runs and the
  Edge-switch top level were not run on this RTL.
* Synthesis of the unit in Lab-min: chapter "Implementation: synthesis, timing and layout".
  Timing was not run.

Capture buffer, what was run on the RTL of this section (every frame keeps its slot to its
join, 32 spare slots in both configurations; Verilator 5.052, assertions on):

* ``make lint`` (Verilator ``-Wall``, slang, Verible's format check) and ``make elab`` (both
  configurations): clean.
* The unit bench (``make test TB=obs``, both configurations): its 38 runs pass, among them
  the capture runs ``cap`` and ``cap2``, written from this section with the bench's own model;
  they now hold 30 matching frames between first word and join (every word and parse result
  before the first join) and require NOREC_SLOT 0 and every entry exact (their header lists
  what they do not cover: trigger changes while frames are in flight, MATCHED after
  STOPPED).
* A fault planted in a copy of the RTL (a deliberate test fault: a commit returns the
  committed frame's slot in place of the entry's old one) failed ``cap`` (Lab-min, seed 71)
  on the record bytes.
* Top level (``make test TB=top``): Lab-min ``capture`` (222 entries compared with the
  model), ``counters``, ``interrupts``, ``driver`` and ``trace`` pass; Edge-switch
  ``capture`` (1,232 entries compared, NOREC_SLOT 0 in every round) and ``trace`` pass.
  ``cap_join`` (written from this section by the test owner, seed 127), Lab-min: short
  frames at line rate, most to a group over the whole replication list, so that the join
  waits and up to 32 frames are parsed and not joined; every frame matching, one-shot and
  wrap rounds and a trigger change in flight: NOREC_SLOT 0 in every round, 48 entries
  checked against the model: passes; Edge-switch ``cap_join`` (768 entries checked, up to 32
  frames parsed and not joined, NOREC_SLOT 0): passes.
* An earlier form of the capture buffer (eight spare slots on Lab-min, slots returned early
  at a check after the parse result) was run on a development bench outside the project; that
  bench was not run on this form.
* Not run: timing of the capture logic at 625 MHz, coverage, formal proofs.

Stage banks of the tracer and RAMs of at least 32 words ("Size per configuration"), what was
run on this RTL (Verilator 5.052, random initial state, assertions on):

* ``make lint`` (Verilator ``-Wall``, slang, Verible's format check) and ``make elab`` (both
  configurations): clean.
* The unit bench (``make test TB=obs``, both configurations): 38 of 38 runs pass, unchanged
  bench.
* Top level (``make test TB=top``, single runs through their result files), Lab-min:
  ``counters``, ``obs_exact``, ``trace``, ``trace_copies``, ``capture`` (222 entries
  compared), ``cap_join`` (48 entries checked, NOREC_SLOT 0), ``interrupts``, ``driver``,
  ``reset_traffic`` and ``random_unicast``: all pass. Edge-switch: ``counters``,
  ``obs_exact``, ``trace``, ``trace_copies``, ``interrupts`` and ``driver`` pass; ``capture``, ``cap_join``, ``reset_traffic`` and ``random_unicast``
  were not completed on this RTL in the Edge-switch configuration (a loaded machine; the
  first two were still running when this chapter was written), so they count as not run.
* Synthesis: ``make synth-unit UNIT=obs UNIT_STEP=synth ITA_CFG=lab`` and the same target in
  the Edge-switch configuration (figures above). Not run: timing, layout, coverage, formal
  proofs.

Init of the counter banks ("Init": events counted from the first cycle after reset, the walk
claiming slots), what was run on this RTL (Verilator 5.052, random initial state, assertions
on):

* ``make lint`` (Verilator ``-Wall``, slang, Verible's format check): clean.
* The unit bench (``make test TB=obs``, both configurations): 38 of 38 runs pass, with two
  bench changes that follow this RTL: the ``carry`` run's preload also writes the bank's
  last-write register when that register holds the preloaded entry (after init it holds the
  walk's last entry), and the ``trace`` test's bursts that must lose nothing stop below the
  slot count (with init two cycles longer, ``trace2`` on Edge-switch filled every slot, where
  the tracer rightly sets FULL). No run of the unit bench sends events during init.
* Top level, Lab-min (``make test TB=top CFG=lab``, single runs through their result files):
  ``counters``, ``reset_traffic``, ``reset_domains``, ``interrupts``, ``trace``, ``capture``
  and ``obs_exact`` pass. None of them sends frames while the banks initialize.
* A development bench outside the project (one bank alone, 40 resets, events from the first
  cycle after each at densities up to one per cycle on one, three or all entries, the RAM
  words compared with the sums of the events after a quiet period): a bank of 32 entries
  with ingress bulk events and one of 20 entries with single events, no error, the longest
  init 64 and 40 cycles (2 x DEPTH). The same bench with the zero base removed in a copy of
  the bank (a deliberate test fault) fails.
* Not run: synthesis, timing, coverage, formal proofs, ``make mutants``, the Edge-switch top
  level.
