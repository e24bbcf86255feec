Observability unit: counter engine
==================================

The counter engine of the observability unit (OBS, ``rtl/obs``) keeps the block's 64-bit
packet and byte counters in SRAM, counts the events of the event bus at one event per cycle
per source, and serves the counter tables through the table-access bus, including an atomic
read and clear. Watermarks, latency histograms, the capture buffer, the packet tracer and
the atomic snapshot of all counters are further parts of the observability unit and are not
in this engine (see "Known limitations").

Function
--------

Seven counter banks, one per event source of ``evt_bus_t``:

============== ============== ============================== ===============================
Bank           Event          Index (entries)                Table
============== ============== ============================== ===============================
BANK_RX        ``rx``         port incl. CPU (NPORTS + 1)    TBL_OBS_PORT_CNT, dir 0
BANK_TX        ``tx``         port incl. CPU (NPORTS + 1)    TBL_OBS_PORT_CNT, dir 1
BANK_ENQ       ``enq``        global queue id (total queues) TBL_OBS_Q_CNT, kind 0
BANK_DEQ       ``deq``        global queue id                TBL_OBS_Q_CNT, kind 1
BANK_QDROP     ``qdrop``      global queue id                TBL_OBS_Q_CNT, kind 2
BANK_DROP_ING  ``drop_ing``   drop reason (32)               TBL_OBS_DROP_CNT (sum of both)
BANK_DROP_CORE ``drop_core``  drop reason (32)               TBL_OBS_DROP_CNT (sum of both)
============== ============== ============================== ===============================

Each event adds one packet and ``bytes`` to its entry. Because ING and the pipeline may both
report a drop in the same cycle, the drop-reason table has two banks, one per source, and a
table read returns their sum; a read and clear clears both.

Every entry is ``obs_cnt_t`` (``ita_obs_pkg``), 128 bits, which is also the table data:

========== ============ ===========================
Data bits  Field        Meaning
========== ============ ===========================
63:0       ``pkts``     packets counted
127:64     ``bytes``    bytes counted (sum of ``cnt_evt_t.bytes``)
========== ============ ===========================

In TA_RDATA0..3: TA_RDATA0 = packets 31:0, TA_RDATA1 = packets 63:32, TA_RDATA2 = bytes
31:0, TA_RDATA3 = bytes 63:32.

Table index layouts (every ``ta_req_t.index`` bit above the layout must be zero):

================= =========================== ============================================
Table             Index                       Range
================= =========================== ============================================
TBL_OBS_PORT_CNT  ``{dir[4], port[3:0]}``     dir 0 (rx) or 1 (tx); port 0 to CFG.NPORTS
TBL_OBS_Q_CNT     ``{kind[8:7], qid[6:0]}``   kind 0 enqueue, 1 dequeue, 2 drop; qid below
                                              (CFG.NPORTS + 1) * CFG.NQUEUES
TBL_OBS_DROP_CNT  ``reason[4:0]``             0 to 31
================= =========================== ============================================

Access rules: a read (``wr = 0``) returns the entry; with ``clr = 1`` the entry is also set
to zero in the same pipeline pass, so no event is lost or counted twice between the read and
the clear. A write (``wr = 1``) or an index outside the layout or range is answered with
``err = 1`` and ``rdata = 0`` the cycle after the request. Other table ids are ignored
(``o_ta_rsp`` stays zero). The answer is one ``o_ta_rsp`` pulse with the request's tag;
outside it ``o_ta_rsp`` is all zero.

Init: after reset the engine writes zero into every entry of every bank, one entry per cycle
in all banks together (72 cycles on Edge-switch, 32 on Lab-min), then raises
``o_init_done``. A table access that arrives during the sweep waits for its end. No event
arrives during the sweep, because ING accepts frames only after every unit's init is done
(asserted).

Modules
-------

================= =========================================================================
Module            Function
================= =========================================================================
ita_obs           request decode, access control, result sum, answer, init sweep, banks
ita_obs_cnt_bank  one bank: RAM, slot selection, event buffer, update pipeline with
                  forwarding
ita_obs_pkg       ``obs_cnt_t``, index layouts, banks, CLAIM_WAIT
================= =========================================================================

Interfaces
----------

============= ===== ==================================================================
Signal        Dir   Description
============= ===== ==================================================================
i_clk         in    core clock
i_rst_n       in    synchronous reset of the core domain
i_evt         in    ``evt_bus_t``: seven ``cnt_evt_t`` sources, one event per cycle each
i_ta_req      in    ``ta_req_t`` from CTL (write data unused: the tables are read only)
o_ta_rsp      out   ``ta_rsp_t``, zero outside its one-cycle pulse
o_init_done   out   init sweep finished (level)
============= ===== ==================================================================

Pipeline and latency
--------------------

Each bank has a four-stage update pipeline:

===== ===================================================================================
Stage Work
===== ===================================================================================
S0    slot selection (buffered event, access, or event) and RAM read issue
S1    RAM read data; forwarding of the entry written in the previous cycle
S2    low 32-bit halves: packets + 1 (or + 0 for an access), bytes + ``bytes``; carries
      registered
S3    high 32-bit halves + carry; write back (zero for a clear); access result registered
===== ===================================================================================

Each stage holds at most a RAM read plus a small multiplexer, or one 32-bit add behind a
three-way multiplexer (S2) or a two-way one (S3), for the 625 MHz core clock.

Access latency without events, in core cycles from the request pulse (cycle 0): cycle 1
the bank issues the access (S0), cycles 2 to 4 S1 to S3, cycle 5 the bank's result register,
cycle 6 the engine has collected every bank's result, cycle 7 the low halves of the sum,
cycle 8 the answer on ``o_ta_rsp`` (high halves of the sum in the answer register).
With events the access waits for a slot (below).

RAMs
----

Every bank is one ``ita_ram_1r1w`` of 128 bits, one read and one write per cycle:

============== ========================= ======================== =========================
Bank           Edge-switch (W x D)       Lab-min (W x D)          Access rate
============== ========================= ======================== =========================
RX, TX         128 x 9 each              128 x 5 each             1 read + 1 write per cycle
ENQ, DEQ,      128 x 72 each             128 x 20 each            1 read + 1 write per cycle
QDROP
DROP_ING,      128 x 32 each             128 x 32 each            1 read + 1 write per cycle
DROP_CORE
============== ========================= ======================== =========================

In total 38,912 bits on Edge-switch (the three queue banks, 9,216 bits each, are above the
wrapper's flop limit of 4,096 bits) and 13,824 bits on Lab-min. The RAM contents are never
trusted: the init sweep clears them.

Hazards and how they are resolved
---------------------------------

* Read-modify-write on one entry by consecutive operations. The RAM returns the old word for
  a read of the address written in the same cycle, and an operation writes back three
  cycles after its read, so the RAM data of an operation misses up to three predecessors.
  Their values are forwarded: in S1 the entry written in the previous cycle (the operation
  three ahead); in S2 the low halves of the operation one ahead (registered in S3, zero if
  it clears) or of the one two ahead (just written); in S2 the high halves of the one two
  ahead; in S3 the high halves of the one one ahead (just written). The most recent match
  wins, and the low and high halves always come from the same predecessor, so every event
  counts, back-to-back events on one entry and carries across bit 32 included.
* Read and clear against concurrent events: the access is one operation of the same
  pipeline; it takes the forwarded value (every earlier event included), reports it, and
  writes zero; a later event forwards from the zero. No event is lost or counted twice.
* Slots. An event takes the RAM read port in its cycle. An access takes a cycle without an
  event; once it has waited CLAIM_WAIT (16) cycles it claims the next cycle in which the
  bank's event buffer is empty: the event of that cycle waits in the one-entry buffer. The
  buffered event issues before anything else in the next cycle and a new event then takes
  the buffer in its place, so the buffer never overflows and no event is lost (asserted);
  the buffer empties at the first cycle without an event. No access starts while the buffer
  is full. A bank reports when the access could issue; the engine issues it in every bank of
  the access in one cycle, so the two drop banks of a drop-reason entry are read (and
  cleared) in the same cycle and the sum is the count of that cycle.
* Two drop sources in one cycle: separate banks, summed at read.
* A new request while one is in progress replaces it: the engine clears its pending and
  collected state; a bank result or sum of the old request still in flight carries the old
  tag and is not collected (bank results are matched by tag), and CTL ignores an answer
  with an old tag. An err answer in the same cycle as the sum of a replaced request wins.
* Power-up: in the first reset cycle the pipeline flops still hold their power-up state, so
  the RAM enables are gated by the reset.

Registers and tables served
---------------------------

TBL_OBS_PORT_CNT (0x90), TBL_OBS_Q_CNT (0x91), TBL_OBS_DROP_CNT (0x92), read only. No
registers.

Assertions
----------

* ``ita_obs_cnt_bank``: every counted event is issued in its cycle or held in the buffer; a
  buffered event issues in the next cycle; event and access indices are in range; no event
  arrives and no operation is in flight during the init sweep; an access issues only when
  requested. The RAM wrapper checks its addresses.
* ``ita_obs``: pending and collected banks are within the banks of the access; no result
  before its bank took the access; both drop banks issue an access in the same cycle; an access is served by one bank or by both drop banks;
  the response bus is zero outside a response; a request is a one-cycle pulse.

Known limitations
-----------------

* Access latency under load. An access is served within CLAIM_WAIT + 10 cycles when its
  bank's event buffer is empty; after a claim the buffer stays full until a cycle without an
  event on that bank, and a further access to that bank waits until then. Under an
  uninterrupted burst of one event per cycle on one source, an access to that bank after the
  first therefore waits for the end of the burst, and fails with a table-access timeout if
  the burst outlasts TA_TIMEOUT. The event sources issue at most one event per frame, so a
  burst of one per cycle can only come from frames queued in a FIFO (for example the
  ingress FIFOs released at once after back-pressure), and ends when those frames are out.
* An event with an index outside its bank is not counted (asserted, never expected).
* Not in this engine: atomic snapshot of all counters at one cycle, per-queue watermarks,
  latency histograms, the capture buffer (and its counter freeze), the packet tracer. These
  are features of the observability unit in the requirements that this release does not
  build.
* Counter width: 64 bits; they wrap after 2^64 (not reachable in practice).

What was run
------------

* Verilator 5.052 ``--lint-only -Wall`` with ``lint/verilator.vlt`` and slang on ``ita_obs``
  for CFG_EDGE and CFG_LAB (through a local wrapper for CFG_LAB): clean.
* Yosys ``read_slang --ignore-assertions``, ``hierarchy``, ``proc``, latch check, ``flatten``,
  ``check -assert`` for both configurations: clean.
* A development bench (outside the project, not in the test suite), both configurations,
  several seeds, random initial state, up to 50,000 cycles: random events on all seven
  sources (densities from 10% to 100%, indices over the whole range and over two hot
  entries, so that back-to-back events on one entry are common), random reads and reads with
  clear, writes and out-of-range indices (err), unowned table ids (no answer), replacement of
  a read in progress, counters preloaded just below the 32-bit wrap of their low halves.
  Each read is checked against a model: cleared sum plus the value must lie between the
  model's total at the request and at the answer; at the end every entry is read with no
  traffic and must equal the model exactly. A directed part with an event on every bank in
  every cycle checks that an access after a gap is answered within 28 cycles. It passed.
  The bench found each of twelve faults planted one at a time in copies of the RTL (each of
  the five forwarding paths removed, a dropped carry, a lost buffered event, a buffered
  event not given priority, a clear that keeps the low half, no claim, a lost second drop
  bank, drop banks issuing in different cycles); these were deliberate test faults in
  copies, not changes of the RTL.
* Not run: the project's unit test of the counter engine (written by another engineer from
  the specification), formal proofs, coverage, synthesis and timing.
