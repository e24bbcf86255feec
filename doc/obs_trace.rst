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
Stage Name       When the record is made, and what it holds
===== ========== ============================================================================
0     TRC_ING    the frame's first word is taken on the core bus from the ingress aggregator
                 into the parser (``sop``, valid and ready): ``trc_ing_t`` = source port, inject
                 mode, inject port, inject queue, length, drop reason DROP_NONE, ingress
                 timestamp bits 23:0, from the word's ``sop_meta_t``. Or the aggregator drops
                 the traced inject frame (below): source port = the CPU port, the inject
                 header's mode, port and queue (as decoded, also from an invalid header),
                 length = the payload bytes received, the drop reason, timestamp 0; ``last``
1     TRC_PRS    the parse result leaves the parser (``o_res_vld``): ``trc_prs_t`` = presence
                 vector, malformed cause (MAL_NONE when not malformed), fragmented, parse
                 stop, EtherType, IP protocol, TTL or hop limit, VID of the outer tag (0
                 without a tag; ``vlan0_tci`` bits 11:0 when the outer tag is present)
2     TRC_EM     the exact-match results reach the resolver, for a frame whose lookups were
                 made (not for a directed inject frame, a malformed frame or a frame with a
                 bad inject header): ``trc_em_t`` = destination hit, destination, where
                 (0 hash-0 bucket, 1 hash-1 bucket, 2 CAM), location bits 13:0; the same
                 four fields of the source lookup
3     TRC_LPM    the prefix-match result reaches the resolver, only for a frame whose prefix
                 lookup was made (routable header to the router MAC): ``trc_lpm_t`` = family
                 (``lpm_family_e``), hit, next hop
4     TRC_RSV    the packet descriptor leaves the resolver (``o_desc_vld``): ``trc_rsv_t`` =
                 action, destination port, destination queue, group, drop reason, trap
                 reason, copy to CPU, mirror, routed (``rw.routed``), next hop (``rw.nhop``),
                 ingress VLAN, traffic class
5     TRC_BM     the buffer manager's decision on the frame, once per frame: ``trc_bm_t`` =
                 admitted, mcast, drop reason, queue id, head cell, cells. Made at the join
                 for a frame dropped there (error mark, descriptor action drop, buffer
                 exhausted; mcast 0, queue id 0) and for a frame handed to the replicator (admitted 1, mcast 1,
                 queue id 0); made at the enqueue stage for a unicast frame (admitted 1 with
                 its global queue id, or admitted 0 with DROP_ADMISSION or
                 DROP_NO_DESCRIPTOR)
6     TRC_MCR    the outcome of each copy request of the replicator, decided by the buffer
                 manager's enqueue stage: ``trc_mcr_t`` = enqueued, drop reason (DROP_NONE when
                 enqueued), port, queue, VLAN operation and VID of the copy, trap reason of
                 the copy; for a frame without any copy, one record with enqueued 0 and
                 DROP_EMPTY_GROUP (port, queue and the rest zero)
7     TRC_ENQ    the queue manager takes an enqueue request (``enq_req_t``) of the frame or
                 of one copy: ``trc_enq_t`` = port, queue, mcast, head cell, cells, enqueue
                 timestamp bits 23:0 (the timestamp the queue manager writes as ``ts_enq``)
8     TRC_DEQ    the queue manager's dequeue response (``deq_rsp_t``) of the frame or copy:
                 ``trc_deq_t`` = port, queue, head cell, length, sojourn (timestamp of the
                 response cycle minus ``ts_enq``, saturated at 2^24 - 1)
9     TRC_EDIT   the editor's edits (chapter "Packet editor and dispatcher"):
                 ``trc_edit_t``
10    TRC_TX     the frame or copy handed to the MAC or the trap port, or aborted (chapter
                 "Packet editor and dispatcher"): ``trc_tx_t``
===== ========== ============================================================================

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

The tracer takes the eleven taps into eleven stage FIFOs (four entries each, in flops), and
a round-robin merge writes up to two records per cycle from the non-empty FIFOs into the
record RAM: two ``ita_ram_1r1w`` banks of ``CFG.TRACE_RECORDS`` / 2 words of 117 bits, one for
the even and one for the odd slots, so that the two records of a cycle go to two consecutive
slots in one cycle. The first arbiter serves every non-empty FIFO in turn, the second one
the FIFOs the first did not grant; the record of the first arbiter takes the lower slot. Each record is stamped, when it
reaches the tracer (the cycle after its stage's event), with the control unit's timestamp
``ts_t``. A record read by table access (TBL_OBS_TRC_REC) is one 128-bit word:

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

Ordering. Records are in the RAM in the order of the merge, which is not the order of the
events: records of different stages that arrive within a few cycles may be written in any
order among them. Software orders records by TS; the records of one frame or one copy are in
pipeline order when sorted by STAGE (the stage numbers follow the pipeline), which is the
rule to use within one trace id. Along one frame or copy the TS values do not decrease with
the stage number (each stage's record is made when its decision is taken, and the MCR record
of a copy one cycle before the copy's ENQ record); records of the resolver's stages (EM, LPM,
RSV) are made at the resolver's own stages. Two records of one stage are in TS order, and two
records of one stage arriving in the same cycle cannot exist (one record per tap per cycle).

Modes, full and lost records
----------------------------

* Stop (WRAP 0, the reset value): once every slot is written, further records are not
  written; each is counted in LOST_FULL and FULL is set, until a clear. When two records are
  merged in the cycle that fills the last slot, the second one is counted in LOST_FULL.
* Wrap (WRAP 1): after the last slot the pointer returns to slot 0 and the oldest records are
  overwritten; WRAPPED is set; no record is lost for lack of space.
* A record that finds its stage FIFO full (the taps together delivered more than two records
  per cycle for long enough to fill the stage's four entries) is not written and is counted
  in LOST_BUSY. A traced frame flooded to the eight ports of Edge-switch makes its
  replicator and enqueue records at one per cycle each, two per cycle together; the merge of
  two per cycle is sized for that. It is counted, never lost silently; the tracer's assertions check that every
  record taken from a tap is written to the RAM or counted in LOST_FULL or LOST_BUSY.
* While EN is 0 the taps are ignored: nothing is written or counted.
* A clear (CTRL write with CLR set) sets WPTR, WRITTEN, COMPLETE, LOST_FULL, LOST_BUSY, FULL
  and WRAPPED to zero and marks every slot unwritten (VALID 0); records still in the stage
  FIFOs at the clear are written after it. The RAM itself is not swept: VALID is derived
  from WPTR and WRAPPED.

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
         127:96   R       LOST_BUSY: records lost to a full stage FIFO (saturating)
2 COUNT  31:0     R       COMPLETE: records with LAST taken since the last clear (written or
                          lost; saturating)
3        127:0    R       zero
======== ======== ======= ===================================================================

A write of entry 1, 2 or 3 is answered with ``err``. ``clr`` of the request is ignored. The
answer to a write of entry 0 shows the entry as written (CLR reads 0).

TBL_OBS_TRC_REC (0x9D), index = slot, below ``CFG.TRACE_RECORDS``; read only (a write, or
a slot at or above ``CFG.TRACE_RECORDS``, is answered with ``err``). The answer is the
record word above.

Latency: every answer of both tables, error answers included, is on ``o_ta_rsp`` of OBS in
cycle 3 (request pulse in cycle 0); a write of CTRL takes effect in cycle 1 (a clear then
applies to the records merged from cycle 1 on). The record RAM has a read port of its own for
the table access, so an access never waits for the merge and never stalls it. A read sees
every record written up to the cycle of its request; a slot written later reads as it was
(VALID 0 in stop mode, the older record in wrap mode). STATUS and COUNT are sampled in
cycle 1.

Interrupt
---------

IRQ_OBS_TRACE (``irq_bit_e`` bit 13) pulses for one cycle for each record with LAST that the
merge takes, in the cycle after its RAM write (or after it was counted in LOST_FULL); when
both records of a cycle have LAST, the second pulse follows one cycle later (a count of due
pulses, 8 bits, asserted never to fill). A trace is complete in the RAM when its interrupt is
seen unless LOST_FULL or LOST_BUSY moved. A record with LAST lost to a
full stage FIFO raises no interrupt (LOST_BUSY counts it). COMPLETE counts the records with
LAST that the merge took, which is the number of pulses.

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

* No read of an empty stage FIFO (a record that finds its FIFO full is refused by the FIFO
  and counted in LOST_BUSY; the conservation check below catches one that is not).
* The merge's two grants are one-hot, never the same FIFO, the first whenever a FIFO holds
  a record, the second whenever two do; the second merge register holds a record only with
  the first; every record written goes to exactly one bank.
* Conservation, counted in the simulation apart from the status counters: records taken
  from the taps = records written + records lost + records in the stage FIFOs and the merge
  register; and WRITTEN, LOST_FULL + LOST_BUSY equal those counts (while no counter can
  have saturated; a clear restarts both).
* Stop mode never writes past the last slot; the write pointer stays below
  ``CFG.TRACE_RECORDS``.
* A stage's record type fits 64 bits, and the record word's fields fit 128 bits
  (elaboration).
* ``ita_bm``: the two sources of the BM tap (the join, delayed, and the enqueue stage) never
  give a record in the same cycle.
* ``ita_ing``: a traced drop event of the inject port is taken only while no ING drop record
  waits.

Known limitations
-----------------

* A stage FIFO holds four records; traced frames that together make more than two records
  per cycle for longer than that lose records, counted in LOST_BUSY. There is no bound that
  rules this out for every traffic: a traced frame may have as many copies as its
  replication list has entries.
* The timestamp is the cycle the record reached the tracer, one cycle after the stage's
  event (three cycles after the join for a BM record decided at the join).
* The stage FIFOs cost 11 x 4 x 113 bits of flops in both configurations; not synthesized
  yet.
* The tracer counts the records it is offered; a record that a stage does not make is not
  counted anywhere. The transmit side holds the trace flag and id of every frame in flight
  on a port in its transmit trace table (chapter "Packet editor and dispatcher", trace
  records), sized for the shortest frames; the bound is asserted in simulation, not counted
  in the device.
* The LPM record holds no key (carrying the key to the result would take a delay line in the
  resolver); the key is the parse result's destination address or label.

What was run
------------

On the RTL of this chapter (Verilator 5.052, assertions on):

* ``make lint`` (Verilator ``-Wall``, slang, Verible's format check) and ``make elab`` (both
  configurations): clean.
* The OBS unit bench, ``make test TB=obs`` (both configurations): its 38 runs pass, among
  them ``trace`` and ``trace2`` (records on the eleven taps one at a time and in bursts on all
  stages, stop and wrap modes, LOST_FULL and LOST_BUSY, clear, EN, every slot read back, the
  interrupt), written from this chapter.
* Top level, Lab-min (``make test TB=top CFG=lab``, runs ``random_unicast``, ``routed``,
  ``mc_random``, ``counters``, ``trace``): all five pass. ``trace`` sends traced inject frames
  of every kind (bridged, flooded, routed, multicast, trapped, dropped by the aggregator, the
  resolver, admission and the replicator, directed) under background traffic and compares
  every record read back with the reference model's, stop and wrap modes overfilled.
* Top level, Edge-switch, run ``trace``: fails. Its six batches pass record for record with
  LOST_BUSY 0; the two phases that overfill the record RAM read one (wrap mode) or two (stop
  mode) records fewer than predicted, each a record with LAST, with LOST_BUSY 0 and no
  assertion failure of the tracer (see "Known limitations"), and one editor record that the
  model did not predict.
  The same run with the merge limited to one record per cycle lost 2 to 4 records per batch
  to LOST_BUSY; the merge takes two for that reason.
* A development bench of ``ita_obs_trace`` alone (outside the project, both configurations):
  one record per stage with every field read back, error answers, the answer cycle, bursts
  on all taps, stop mode filled (also with two records at the last slot), wrap mode, clear
  during a burst, EN 0; no assertion failed. One fault planted in a copy of the module (a
  deliberate test fault: the FIFO-full losses not counted; on the one-per-cycle form of the
  merge) was caught by the conservation assertion.
* Not run: synthesis and timing of the tracer (two arbiters in series before an 11-input
  mux of 113 bits, the stage FIFOs' 11 x 4 x 113 flops), formal proofs, coverage.
