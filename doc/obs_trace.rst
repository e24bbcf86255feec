Packet tracer
=============

The packet tracer is a part of the observability unit (OBS, module ``ita_obs_trace`` in
``rtl/obs``, instantiated in ``ita_obs``). A frame injected by the CPU with the trace flag
(inject header byte 1 bit 0, trace id in bytes 4-5; chapter "Ingress aggregator", CPU inject
header) leaves one record per stage it passes, with that stage's decision. The records are
kept in a record RAM of ``CFG.TRACE_RECORDS`` entries (Edge-switch 512, Lab-min 64), read by
table access, and the interrupt event IRQ_OBS_TRACE reports every completed trace.

Only traced frames leave records; a frame from a MAC port never does. The trace flag and id
travel with the frame in its metadata (``sop_meta_t``), parse result, descriptor
(``pkt_desc_t``) and queue entry (``qm_pkt_t``), so every copy of a multicast frame carries
them too.

Stages and their taps
---------------------

Every stage has its own tap (``trc_tap_t``: ``vld``, ``id``, ``last``, ``data``), one record
per cycle at most, registered once at the stage. ``data`` is the stage's record type of the
package ``ita_pkg`` (section "Packet trace"), zero-extended to 64 bits, first field in the
most significant bits (SystemVerilog packed order). The taps form ``trc_bus_t``, indexed by
``trc_stage_e``:

===== ========== ============================================================================
Stage Name       When the record is made, and what it holds (bits of ``data``)
===== ========== ============================================================================
0     TRC_ING    the frame's first word is taken on the core bus from the ingress aggregator
                 into the parser (``sop``, valid and ready): ``trc_ing_t`` = 56:53 source port,
                 52:51 inject mode, 50:47 inject port, 46:44 inject queue, 43:30 length, 29:24
                 drop reason DROP_NONE, 23:0 ingress timestamp bits 23:0, from the word's
                 ``sop_meta_t``. Or the aggregator drops the traced inject frame (below):
                 source port = the CPU port, the inject header's mode, port and queue (as
                 decoded, also from an invalid header), length = the payload bytes received,
                 the drop reason, timestamp 0; ``last``
1     TRC_PRS    the parse result leaves the parser (``o_res_vld``): ``trc_prs_t`` = 60:49
                 presence vector, 48:46 malformed cause (MAL_NONE when not malformed), 45
                 fragmented, 44 parse stop, 43:28 EtherType, 27:20 IP protocol, 19:12 TTL or
                 hop limit, 11:0 VID of the outer tag (0 without a tag; ``vlan0_tci`` bits 11:0
                 when the outer tag is present)
2     TRC_EM     the exact-match results reach the resolver, for a frame whose lookups were
                 made (not for a directed inject frame, a malformed frame or a frame with a
                 bad inject header): ``trc_em_t`` = 57 destination hit, 56:45 destination
                 (56:55 kind, 54:45 port or group index), 44:43 where, 42:29 location bits
                 13:0; 28 source hit, 27:16 source destination (27:26 kind, 25:16 index),
                 15:14 where, 13:0 location
3     TRC_LPM    the prefix-match result reaches the resolver, only for a frame whose prefix
                 lookup was made (routable header to the router MAC): ``trc_lpm_t`` = 14:13
                 family, 12 hit, 11:0 next hop
4     TRC_RSV    the packet descriptor leaves the resolver (``o_desc_vld``): ``trc_rsv_t`` =
                 58:57 action, 56:53 destination port, 52:50 destination queue, 49:40 group,
                 39:34 drop reason, 33:30 trap reason, 29 copy to CPU, 28 mirror, 27 routed
                 (``rw.routed``), 26:15 next hop (``rw.nhop``), 14:3 ingress VLAN, 2:0
                 traffic class
5     TRC_BM     the buffer manager's decision on the frame, once per frame: ``trc_bm_t`` =
                 42 admitted, 41 mcast, 40:35 drop reason, 34:28 queue id (global queue id:
                 port x NQUEUES + queue), 27:14 head cell, 13:0 cells. Made at the join
                 for a frame dropped there (error mark, descriptor action drop, buffer
                 exhausted; mcast 0, queue id 0) and for a frame handed to the replicator
                 (admitted 1, mcast 1, queue id 0); made at the enqueue stage for a unicast
                 frame (admitted 1 with its global queue id, or admitted 0 with
                 DROP_ADMISSION or DROP_NO_DESCRIPTOR)
6     TRC_MCR    the outcome of each copy request of the replicator, decided by the buffer
                 manager's enqueue stage: ``trc_mcr_t`` = 31 enqueued, 30:25 drop reason
                 (DROP_NONE when enqueued), 24:21 port, 20:18 queue, 17:16 VLAN operation,
                 15:4 VID of the copy, 3:0 trap reason of the copy; for a frame without any
                 copy, one record with enqueued 0 and DROP_EMPTY_GROUP (port, queue and the
                 rest zero)
7     TRC_ENQ    the queue manager takes an enqueue request (``enq_req_t``) of the frame or
                 of one copy: ``trc_enq_t`` = 59:56 port, 55:53 queue, 52 mcast, 51:38 head
                 cell, 37:24 cells, 23:0 enqueue timestamp bits 23:0 (the timestamp the queue
                 manager writes as ``ts_enq``)
8     TRC_DEQ    the queue manager's dequeue response (``deq_rsp_t``) of the frame or copy:
                 ``trc_deq_t`` = 58:55 port, 54:52 queue, 51:38 head cell, 37:24 length, 23:0
                 sojourn (timestamp of the response cycle minus ``ts_enq``, saturated at
                 2^24 - 1)
9     TRC_EDIT   the editor's edits (chapter "Packet editor and dispatcher"):
                 ``trc_edit_t`` = 51:48 port, 47 routed, 46:45 VLAN operation, 44:43 inner VLAN
                 operation, 42:41 MPLS operation, 40 trap header, 39:34 net length change in
                 bytes (two's complement), 33:20 length after the edits, 19:12 TTL, hop limit
                 or MPLS TTL written (0 where none), 11:0 outer VID after the edits (0
                 untagged, and on the CPU port)
10    TRC_TX     the frame or copy handed to the MAC or the trap port, or aborted (chapter
                 "Packet editor and dispatcher"): ``trc_tx_t`` = 52:49 port, 48:35 length, 34
                 aborted, 33:32 cause (aborted: 0 frame marked in error, 1 port-clock reset,
                 2 transmit disabled), 31:0 timestamp (core cycle of the record)
===== ========== ============================================================================

Bits above a record's most significant field are 0. The enumerations the records carry
(``ita_pkg``):

* inject mode: 0 none (MAC port), 1 pipeline, 2 directed, 3 reserved (invalid header);
* drop reason (``drop_reason_e``): 0 NONE, 1 ING_OVERFLOW, 2 RUNT, 3 OVERSIZE, 4 MAC_ERROR,
  5 RX_DISABLED, 6 MALFORMED, 7 UNKNOWN_VLAN, 8 VLAN_FILTER, 9 SAME_PORT, 10 DISCARD_ENTRY,
  11 NO_ROUTE, 12 TTL_EXPIRED, 13 ADMISSION, 14 BUF_EXHAUSTED, 15 NO_DESCRIPTOR,
  16 EMPTY_GROUP, 17 NEXT_HOP, 18 IP_EXCEPTION, 19 TX_DISABLED, 20 INJECT_HEADER,
  21 SRC_DISCARD, 22 TX_ABORT_RESET, 23 TX_ABORT_BAD;
* presence vector: bit ETH 0, VLAN0 1, VLAN1 2, MPLS0 3, MPLS1 4, IPV4 5, IPV6 6, EXT0 7,
  EXT1 8, TCP 9, UDP 10, PAYLOAD 11;
* malformed cause: 0 none, 1 version, 2 IHL, 3 length, 4 truncated, 5 checksum;
* exact-match destination kind: 0 port, 1 group, 2 discard, 3 trap; where: 0 hash-0 bucket,
  1 hash-1 bucket, 2 CAM;
* prefix family: 0 IPv4, 1 IPv6, 2 MPLS;
* action: 0 forward, 1 group, 2 drop;
* trap reason (``trap_reason_e``): 0 NONE, 1 RESERVED_MC, 2 EM_ENTRY, 3 TTL_EXPIRED, 4 ROUTE,
  5 ROUTER_MAC, 6 COPY, 7 INJECT_DIRECTED, 8 NO_ROUTE, 9 IP_EXCEPTION;
* VLAN operation: 0 none, 1 push, 2 pop, 3 rewrite; MPLS operation: 0 none, 1 push, 2 pop,
  3 swap.

The editor and transmit taps belong to the packet editor and dispatcher and are described in
its chapter (``o_trc_edit`` and ``o_trc_tx`` of ``ita_ped``).

The ``last`` flag marks the record that ends the trace of a frame or of one copy: a drop
(the BM record of a frame not admitted, an MCR record of a copy not enqueued) or the TX
record. No other record has ``last`` set.

Where the records come from (taps registered once, no delay of the frame's data): ING from
the aggregator (output ``o_trc`` of ``ita_ing``: the core bus into the parser, and the drop
events of the inject port, whose drop event FIFO carries the frame's trace flag and id
beside the event), PRS from the parse result, RSV from the descriptor, ENQ
from the enqueue request and DEQ from the dequeue response, all in the top level; EM and LPM
from the resolver, which holds the lookup results aligned with the frame (outputs
``o_trc_em``, ``o_trc_lpm`` of ``ita_rsv``); BM and MCR from the buffer manager (outputs
``o_trc_bm`` and ``o_trc_mcr`` of ``ita_bm``), whose enqueue stage decides both a unicast
frame's admission and each copy's; EDIT and TX from the editor and dispatcher. The BM record
of a frame decided at the join is delayed two cycles into the slot in which the enqueue stage
decides a unicast frame joined in the same cycle, so that the two sources of the BM tap never
give a record in the same cycle (the join takes one frame per cycle; asserted).

What a frame leaves
-------------------

* A bridged or routed unicast frame: ING, PRS, EM, LPM (routed only, or a frame to the
  router MAC whose prefix lookup was made), RSV, BM (admitted, mcast 0), ENQ, DEQ, EDIT, TX
  (last). A frame trapped to the CPU port is a unicast frame to the CPU port: the same
  records, TX on the trap port.
* A directed inject frame: ING, PRS, RSV (no lookups: no EM and no LPM record), BM, ENQ, DEQ,
  EDIT, TX.
* A multicast frame (group, flood, or a forwarded frame with mirror or copy to CPU): ING, PRS,
  EM, LPM where made, RSV, BM (admitted 1, mcast 1), then per copy: MCR and, for a copy
  enqueued, ENQ (mcast 1), DEQ, EDIT, TX (last). Every copy's trace ends with its own
  ``last`` record, so a frame of N copies leaves N records with ``last``. The copies of one
  frame share its trace id and are told apart by their port and queue.

What a drop leaves
------------------

================================ ===========================================================
Where the frame is dropped       Records
================================ ===========================================================
ING (DROP_RUNT,                  one ING record with the drop reason, last; an oversize
DROP_INJECT_HEADER; the inject   inject frame is truncated and dropped by BM (below)
port never drops for overflow)
PRS (malformed)                  PRS with its malformed cause; the resolver then drops the
                                 frame as DROP_MALFORMED: as a resolver drop
RSV (any drop reason of the      ING, PRS, EM and LPM where made, RSV with action ACT_DROP
resolver)                        and the reason, BM with admitted 0, the same reason, last
BM at the join (DROP_OVERSIZE,   ING, PRS, EM, LPM where made, RSV, BM with admitted 0 and
DROP_MAC_ERROR,                  the reason, last
DROP_BUF_EXHAUSTED)
BM at the enqueue stage,         as above, BM with admitted 0 and DROP_ADMISSION or
unicast                          DROP_NO_DESCRIPTOR, last
MCR, one copy                    the copy's MCR record, enqueued 0, DROP_ADMISSION or
                                 DROP_NO_DESCRIPTOR, last
MCR, no copy at all              one MCR record, enqueued 0, DROP_EMPTY_GROUP, last
PED (transmit disabled, abort)   the TX record of the frame or copy, as the chapter "Packet
                                 editor and dispatcher" gives it, last
================================ ===========================================================

The stage where a frame was dropped is the first of its records that shows the drop: an ING
record with ``last``, an RSV record with ACT_DROP, else the BM, MCR or TX record with
``last``.

An ING drop record and a frame start record of another traced frame in the same cycle: the
start record goes first, the drop record one cycle later; while it waits, the next traced
drop event of the inject port stays in its FIFO (the inject stream is back-pressured when
that FIFO fills), so no ING record is lost.

Record RAM and its layout
-------------------------

The tracer takes every record the taps offer in a cycle (at most eleven, one per tap) into
its input register (R1), stamped with the control unit's timestamp ``ts_t`` of that cycle
(the cycle after its stage's event: the record *reaches the tracer*). In the next cycle (W)
the records of that cycle take consecutive slots from the write pointer WPTR, in stage
order (the lowest stage number first), and all of them are written into the record RAM in
that same cycle. The record RAM has one of two organizations, chosen at elaboration from
``CFG.TRACE_RECORDS``; both take every record of R1 in the cycle W, and both answer a table
read in the same cycle:

* **Slot banks** (Edge-switch): sixteen ``ita_ram_1r1w`` banks of ``CFG.TRACE_RECORDS`` / 16
  words of 117 bits (Edge-switch 32 words), slot bits 3:0 selecting the bank: the at most
  eleven consecutive slots of one cycle fall into eleven different banks, so every bank takes
  at most one record per cycle. Sixteen is the smallest power of two that is at least the
  number of taps.
* **Stage banks** (Lab-min): one ``ita_ram_1r1w`` bank per tap of ``CFG.TRACE_RECORDS`` words
  of 113 bits (id, last, data, timestamp; Lab-min 64 words), written at the slot of that
  tap's record, and a 4-bit register per slot that holds the stage whose bank has the slot's
  record (the slot's STAGE field). Each tap gives at most one record per cycle, so every bank
  takes at most one write per cycle; the slots of one cycle are distinct, so every slot
  register takes at most one stage. A table read looks up the slot's stage in its register and
  reads that bank at the slot (cycle 1), as the slot banks read the bank of the slot. A record
  overwritten in wrap mode by a record of another stage stays in its old bank, no longer
  referenced.

The tracer uses stage banks when a slot bank would have fewer than 16 words
(``CFG.TRACE_RECORDS`` below 256): the RAM map keeps arrays of fewer than 16 words in flops
(chapter "Implementation: synthesis, timing and layout"), so the Lab-min slot banks of 4 words
were 7,488 flip-flops with their write multiplexers, while its stage banks of 64 words are
register-file tiles. At 256 slots and more the slot banks are tiles themselves and need
fewer of them (Edge-switch, counted from the RAM map's area rule, not synthesized: 16 banks
of 3 tiles of 32 x 46 against 11 banks of 8 tiles of 128 x 64), and need no per-slot stage
register. ``CFG.TRACE_RECORDS`` must be a power of two of at least 32 (checked at
elaboration). A record read by table access (TBL_OBS_TRC_REC) is one 128-bit
word:

========== =========== ==================================================================
Data bits  Field       Meaning
========== =========== ==================================================================
63:0       DATA        the stage's record (``trc_*_t``), zero-extended
79:64      ID          the frame's trace id
83:80      STAGE       ``trc_stage_e``
84         LAST        the trace of the frame or copy ends with this record
85         VALID       the slot was written since the last clear; 0: every other bit is 0
95:86      zero
127:96     TS          timestamp (core cycles) of the cycle the record reached the tracer
========== =========== ==================================================================

Slots are written in order from slot 0 (the write pointer WPTR).

No record waits. Every tap delivers at most one record per cycle, R1 holds one per tap,
and R1 is written out completely in the next cycle, whatever the taps delivered in the
cycles before; so no record is ever lost for lack of room, at any rate of traced frames and
for any number of copies of a frame. LOST_BUSY (records lost for lack of room) stays in
STATUS for software and always reads 0. No traced frame is held or delayed for the
tracer: the tracer does not admit traced frames, and no unit waits for it.

Why not a hold of traced frames with small per-stage FIFOs: the copy stages (MCR, ENQ, DEQ,
EDIT, TX) leave one record per copy, and the largest number of copies of one frame is the
replication list's length plus the mirror and CPU copies, up to ``CFG.REP_ENTRIES`` + 2
(Edge-switch 4,098, Lab-min 34). A tracer that admits a traced frame only when its stage
FIFOs can take every record the frame can still leave would need FIFOs of that many entries
at each of the five copy stages, and would make the next traced frame wait while copies sit
in a paused queue. Writing each cycle's records in that cycle needs neither.

Ordering. Records are in the RAM in the order they reached the tracer: by TS, and records
with the same TS in stage order. So slot order is TS order (wrap mode: from WPTR, the oldest
slot, round to WPTR - 1). The records of one frame or one copy are in pipeline order when
sorted by STAGE (the stage numbers follow the pipeline), which is the rule to use within
one trace id. Along one frame or copy the TS values do not decrease with the stage number
(each stage's record is made when its decision is taken, and the MCR record of a copy one
cycle before the copy's ENQ record); records of the resolver's stages (EM, LPM, RSV) are made
at the resolver's own stages. Two records of one stage are in TS order, and two records of
one stage arriving in the same cycle cannot exist (one record per tap per cycle).

Modes, full and lost records
----------------------------

* Stop (WRAP 0, the reset value): once every slot is written, further records are not
  written; each is counted in LOST_FULL and FULL is set, until a clear. When several
  records reach the tracer in the cycle that fills the last slot, those whose slots would be
  past it (the higher stage numbers) are counted in LOST_FULL.
* Wrap (WRAP 1): after the last slot the pointer returns to slot 0 and the oldest records are
  overwritten; WRAPPED is set; no record is lost for lack of space.
* LOST_BUSY is always 0 (above, "No record waits"). The tracer's assertions check that every
  record taken from a tap is written to the RAM, counted in LOST_FULL, or in R1.
* While EN is 0 the taps are ignored: nothing is written or counted.
* A clear (CTRL write with CLR set) sets WPTR, WRITTEN, COMPLETE, LOST_FULL, FULL and WRAPPED
  to zero and marks every slot unwritten (VALID 0); records in R1 at the clear are written
  after it, from slot 0. The RAM itself is not swept: VALID is derived from WPTR and WRAPPED.

Tables
------

The tracer owns the table ids 0x9C and 0x9D.

TBL_OBS_TRC_CTRL (0x9C), index = entry (every index bit above bit 1 must be zero):

======== ======== ======= ===================================================================
Entry    Bits     Access  Meaning
======== ======== ======= ===================================================================
0 CTRL   0        R/W     EN: records are taken (reset 1)
         1        R/W     WRAP: 1 wrap, 0 stop when full (reset 0)
         8        W       CLR: a write with this bit set clears the tracer (above); reads 0
1 STATUS 15:0     R       WPTR: the slot the next record is written to
         16       R       WRAPPED: the pointer has wrapped since the last clear (wrap mode)
         17       R       FULL: stop mode and every slot written; records are being lost
         63:32    R       WRITTEN: records written since the last clear (saturating)
         95:64    R       LOST_FULL: records lost in stop mode with every slot written
                          (saturating)
         127:96   R       LOST_BUSY: always 0 (no record waits for room, "Record RAM
                          and its layout")
2 COUNT  31:0     R       COMPLETE: records with LAST taken since the last clear (written or
                          lost in LOST_FULL; saturating)
3        127:0    R       zero
======== ======== ======= ===================================================================

A write of entry 1, 2 or 3 is answered with ``err``. ``clr`` of the request is ignored. The
answer to a write of entry 0 shows the entry as written (CLR reads 0).

TBL_OBS_TRC_REC (0x9D), index = slot, below ``CFG.TRACE_RECORDS``; read only (a write, or
a slot at or above ``CFG.TRACE_RECORDS``, is answered with ``err``). The answer is the
record word above.

Latency: every answer of both tables, error answers included, is on ``o_ta_rsp`` of OBS in
cycle 3 (request pulse in cycle 0); a write of CTRL takes effect in cycle 1 (a clear then
applies to the records written from cycle 1 on). The record RAM has a read port of its own
for the table access, so an access never waits for a record write and never stalls one. A
read sees every record written up to the cycle of its request; a slot written later reads
as it was (VALID 0 in stop mode, the older record in wrap mode). STATUS and COUNT are
sampled in cycle 1.

Interrupt
---------

IRQ_OBS_TRACE (``irq_bit_e`` bit 13) pulses for one cycle for each record with LAST that the
tracer takes, in the cycle after its RAM write (or after it was counted in LOST_FULL); when
several records of one cycle have LAST, the further pulses follow one per cycle (a count of
due pulses, 16 bits, asserted never to fill; it fills only if records with LAST reach the
tracer at more than one per cycle on average for tens of thousands of cycles). A trace is
complete in the RAM when its interrupt is seen unless LOST_FULL moved. COMPLETE counts the
records with LAST that the tracer took, which is the number of pulses.

Interfaces
----------

=============== ===== ==================================================================
Signal          Dir   Description
=============== ===== ==================================================================
i_clk, i_rst_n  in    core clock and its synchronous reset
i_ts            in    ``ts_t`` of the control unit (record timestamp)
i_trc           in    ``trc_bus_t``, the eleven taps
i_ta_req        in    ``ta_req_t``; the tracer serves TBL_OBS_TRC_CTRL and
                      TBL_OBS_TRC_REC
o_ta_rsp        out   ``ta_rsp_t``, zero outside its one-cycle pulse (merged into OBS's
                      ``o_ta_rsp``)
o_irq_trace     out   IRQ_OBS_TRACE pulse
=============== ===== ==================================================================

``ita_obs`` has the inputs ``i_trc`` and the output ``o_irq_trace`` for it; the top level
drives ``trc`` and brings the pulse to the control unit's interrupt events.

Assertions
----------

* Slot banks: each bank takes at most one record per cycle; the record of each tap that is
  written goes to the bank and word of its slot; the bank writes of a cycle equal the
  records written. Stage banks: the slot register of every record written holds its stage
  in the next cycle (each bank is written by its own tap only, at the record's slot).
  Both: the record count of R1 equals its records.
* Conservation, counted in the simulation apart from the status counters: records taken
  from the taps = records written + records counted in LOST_FULL + records in R1; and
  WRITTEN and LOST_FULL equal those counts (while no counter can have saturated; a clear
  restarts both). This is the check that no record is lost unaccounted, so that LOST_BUSY
  reading 0 is right.
* Stop mode never writes past the last slot; the write pointer stays below
  ``CFG.TRACE_RECORDS``, and is 0 while FULL.
* The count of due interrupt pulses never fills.
* A stage's record type fits 64 bits, the record word's fields fit 128 bits, and
  ``CFG.TRACE_RECORDS`` is a power of two of at least 32 (elaboration).
* ``ita_bm``: the two sources of the BM tap (the join, delayed, and the enqueue stage) never
  give a record in the same cycle.
* ``ita_ing``: a traced drop event of the inject port is taken only while no ING drop record
  waits.

Known limitations
-----------------

* The timestamp is the cycle the record reached the tracer, one cycle after the stage's event (three
  cycles after the join for a BM record decided at the join).
* Cost (Lab-min): the stage banks are eleven arrays of 64 x 113 bits in register-file tiles
  and the slot stage registers 64 x 4 flip-flops with an 11-way write selection per slot; R1
  holds eleven records of 81 bits and their slot offsets. The slot banks that Lab-min used
  before were 10,603 flip-flops with their read registers (chapter "Implementation"). On
  Edge-switch the slot banks are kept (32 words each, register-file tiles by the RAM map's
  rule; not synthesized in this chapter's runs).
* The write cycle W adds each tap's slot offset to WPTR (an add of ``log2(TRACE_RECORDS)`` bits),
  decodes the bank and selects one of eleven records per bank; R1 counts the records of lower stages
  (a prefix count of eleven valid bits) at the taps. Timing at 625 MHz is not measured (see "What
  was run").
* The count of due interrupt pulses (16 bits) is asserted never to fill; it is not bounded by
  construction: records with LAST can reach the tracer at up to four per cycle (ING drops, BM, MCR,
  TX), and a frame with many copies dropped by admission and transmitted at once can make more than
  one per cycle for a while.
* The tracer counts the records it is offered; a record that a stage does not make is not counted
  anywhere. The transmit side holds the trace flag and id of every frame in flight on a port in its
  transmit trace table (chapter "Packet editor and dispatcher", trace records), sized for the
  shortest frames; the bound is asserted in simulation, not counted in the device.
* The LPM record holds no key (carrying the key to the result would take a delay line in the
  resolver); the key is the parse result's destination address or label.

What was run
------------

On the RTL of this chapter (Verilator 5.052, assertions on), in the work tree of this
change:

* ``make lint`` (Verilator ``-Wall``, slang, Verible's format check) and ``make elab`` (both
  configurations): clean.
* The OBS unit bench, ``make test TB=obs`` (both configurations): its 38 runs pass, among them
  ``trace`` and ``trace2``, written from this chapter: records on the eleven taps one at a time and
  in bursts on all stages (eleven records in every cycle for 6 to 9 cycles: LOST_BUSY 0, every
  record written, every slot exactly the record of its place in the slot order), stop and wrap
  modes, LOST_FULL, clear, EN, every slot read back, the interrupt.
* Three faults planted one at a time in copies of the RTL (deliberate test faults, outside the
  project), each run with ``trace`` (seed 61) or ``cap`` (seed 71) of the unit bench, Lab-min: the
  bank word without the step to the next word for the banks below WPTR's (the assertion
  ``a_slot_bank``), stop mode writing past the last slot (the bench: WRITTEN, LOST_FULL and the
  slots), and a capture commit returning the committed frame's slot in place of the entry's old one
  (the bench: the record bytes): each failed its run.
* Top level (``make test TB=top``, single runs through their result files): Lab-min ``trace``,
  ``capture``, ``counters``, ``interrupts`` and ``driver`` pass; Edge-switch ``trace`` and
  ``capture`` pass. ``trace`` (seed 89) compares every record read back with the reference model's:
  on Lab-min six batches of 45 to 63 records and on Edge-switch six of 114 to 120, each with WRITTEN
  equal to the prediction and LOST_FULL and LOST_BUSY 0, then stop and wrap mode overfilled (Lab-min
  101 records for 64 slots: WRITTEN 64, LOST_FULL 37; Edge-switch 796 and 772 records for 512 slots:
  WRITTEN 512, LOST_FULL 284; wrap mode nothing lost), LOST_BUSY 0 throughout. ``trace_copies``
  (written from this chapter by the test owner, seed 113), Lab-min: traced frames of 7 copies and of
  34 copies (the configuration's largest, ``CFG.REP_ENTRIES`` + 2) back to back, stop and wrap modes
  (batches of 40, 320 and 350 records predicted: every written record equal to the model's,
  LOST_BUSY 0, 232 records compared), and a traced frame behind a first one whose copy waits on a
  paused port: its ING record came about 3,000 cycles before that copy's TX record (no traced frame
  waits): passes. Edge-switch ``trace_copies`` (frames of 11 and 98 copies): fails with two faults,
  both in the overfilled batches, both a copy's EDIT record one cycle before its own DEQ record by
  the model's pairing; everything else of the run (2,119 records compared, LOST_BUSY 0 throughout,
  the paused-port check) passes. The cause is located by reasoning, not by a record dump: the mirror
  copy and a list copy to one port in two queues leave identical EDIT records (the record has no
  queue), and the comparison pairs identical records in slot order, so a copy can be given the other
  copy's earlier EDIT record.
* Not run: timing at 625 MHz of the write cycle (an add of the slot offset, the bank decode and an
  11-to-1 selection per bank), formal proofs, coverage.

Stage banks (Lab-min), what was run on this RTL (Verilator 5.052, random initial state,
assertions on):

* ``make lint`` and ``make elab`` (both configurations): clean.
* The OBS unit bench (``make test TB=obs``, both configurations, unchanged): 38 of 38 runs
  pass, among them ``trace`` and ``trace2`` (eleven records in every cycle for 6 to 9 cycles,
  LOST_BUSY 0, every slot the record of its place in the slot order; in Lab-min these now go
  through the stage banks, in Edge-switch through the slot banks as before).
* Top level, Lab-min: ``trace`` (six batches of 45 to 63 records, each with WRITTEN equal to
  the prediction and LOST_FULL and LOST_BUSY 0; stop mode overfilled with 101 records: WRITTEN
  64, LOST_FULL 37; wrap mode: nothing lost) and ``trace_copies`` (232 records compared,
  LOST_BUSY 0 throughout, the paused-port check) pass. Edge-switch (slot banks, restructured
  into a generate branch without a change of logic): ``trace`` (six batches of 114 to 120
  records, stop mode with 796 records: WRITTEN 512, LOST_FULL 284; wrap mode with 772: nothing
  lost) and ``trace_copies`` pass.
* ``make synth-unit UNIT=obs UNIT_STEP=synth ITA_CFG=lab``: chapter "Observability unit",
  "Size per configuration". Not run: timing of the stage banks' write and read paths at
  625 MHz, formal proofs, coverage.
