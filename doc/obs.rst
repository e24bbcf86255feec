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
ita_obs_cnt_bank  one bank: RAM, slot selection, deferred events, update pipeline with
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
S0    slot selection (access, event, or drain of a deferred event) and RAM read issue
S1    RAM read data; forwarding of the entry written in the previous cycle; increment: the
      event's packet and bytes plus the entry's deferred event, if the operation takes it
      (one 15-bit add)
S2    low 32-bit halves: packets + 0 to 2, bytes + increment; carries registered
S3    high 32-bit halves + carry; write back (zero for a clear); access result registered
===== ===================================================================================

Each stage holds at most a RAM read plus a small multiplexer, or one 32-bit add behind a
three-way multiplexer (S2) or a two-way one (S3), for the 625 MHz core clock. S0 adds to
the slot selection the look-up of the event's and the access's deferred-event flags (a
one-bit multiplexer over the bank's entries); the drain candidate comes from a register. S1
adds a 15-bit add behind the deferred-byte store's output register.

Access latency without events, in core cycles from the request pulse (cycle 0): cycle 1
the bank issues the access (S0), cycles 2 to 4 S1 to S3, cycle 5 the bank's result register,
cycle 6 the engine has collected every bank's result, cycle 7 the low halves of the sum,
cycle 8 the answer on ``o_ta_rsp`` (high halves of the sum in the answer register).
With events the access waits for a slot (below). An error answer (a write, or an index
outside the layout or range) is on ``o_ta_rsp`` in cycle 1: the request decode (a table id
compare and index compares against constants) drives the answer register directly.

Access latency under events, any event rate up to one per cycle on every source: an access
issues at the latest in cycle 17 + V and is answered at the latest in cycle 24 + V, where V
is the number of deferred events (below) in its bank, or in its two banks for the
drop-reason table, when it claims. V is at most the bank depth, so the bound is:

================= ====================== ======================
Table             Edge-switch            Lab-min
================= ====================== ======================
TBL_OBS_PORT_CNT  24 + 9 = 33 cycles     24 + 5 = 29 cycles
TBL_OBS_Q_CNT     24 + 72 = 96 cycles    24 + 20 = 44 cycles
TBL_OBS_DROP_CNT  24 + 64 = 88 cycles    24 + 64 = 88 cycles
================= ====================== ======================

Every figure is far below the default TA_TIMEOUT (4,096 cycles). Deferred events also drain
in cycles with neither event nor access, one per such cycle: a run of V + 2 of them leaves
no flag, so after a gap in the traffic the bound is cycle 24 again.

RAMs
----

Every bank is one ``ita_ram_1r1w`` of 128 bits, one read and one write per cycle, and one
``ita_ram_1r1w`` of 14 bits (``len_t``) with the same depth for the bytes of the deferred
events (read by the operation in S0, written by a deferral), beside one flag per entry in
flops:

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
wrapper's flop limit of 4,096 bits) and 13,824 bits on Lab-min. The deferred-event stores
add 15 bits per entry (14 bits of bytes in the wrapper, which maps them to flops, and the
flag):
298 entries on Edge-switch (4,470 bits), 164 on Lab-min (2,460 bits). The RAM contents are
never trusted: the init sweep clears the counters, and the reset clears the flags (a
deferred byte count is read only under its flag).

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
  event; once it has waited CLAIM_WAIT (16) cycles it claims a cycle with an event, and that
  event is deferred: its bytes go into the bank's deferred-event store at its entry and the
  entry's flag is set. Every later operation on a flagged entry takes the deferred event
  along (one packet more, its bytes added to the increment) and clears the flag: the next
  event on that entry, an access to it, or a drain, which issues a flagged entry alone in a
  cycle with neither event nor access (the candidate is the lowest flagged entry other than
  the previous candidate, found in groups of eight and registered; it is used only if still
  flagged). So a deferred event is counted before anything later on its entry, and no
  event is lost or counted twice (asserted).
* Bounded claim. A cycle whose event finds its entry flagged is never claimed (the event
  takes its deferred one along, so an entry never holds two deferred events), and a flag is
  set only in the cycle in which an access issues, one access at a time. While an access
  waits, every cycle that it cannot claim therefore clears a flag of its bank, and it issues
  after at most V such cycles (V: flags set in its banks when it claims). The bound holds
  for any event pattern at one event per cycle per source; no event is dropped, and no
  search over a RAM is made (the flags are flops, looked up by the event's and the access's
  index).
* Why deferral per entry. With one RAM read port and an event in every cycle, the read
  port is free only when two events of one entry are merged. A buffer of B displaced
  events that merges same-entry events still starves under an event pattern that avoids
  the B buffered entries (a bank with one or two entries more than B suffices), so a bound
  that holds for every pattern needs room for a deferred event of about every entry; one
  event per entry is enough, because a second event on a flagged entry merges with the
  first and issues at once.
* The access and the deferred event of its cycle. The deferred event is newer than the
  access: the access reads (and clears) the entry without it, and the event counts after
  it. A bank reports when the access could issue; the engine issues it in every bank of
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

* ``ita_obs_cnt_bank``: every counted event is issued in its cycle or deferred; a deferral
  never overwrites a deferred event; every operation on a flagged entry takes its deferred
  event; only an access defers an event; event, access and drain indices are in range; no
  event arrives, no operation is in flight and no flag is set during the init sweep; an
  access issues only when the bank is ready. The RAM wrappers check their addresses.
* ``ita_obs``: pending and collected banks are within the banks of the access; no result
  before its bank took the access; both drop banks issue an access in the same cycle; an
  access is served by one bank or by both drop banks; the response bus is zero outside a
  response; a request is a one-cycle pulse.

Known limitations
-----------------

* Access latency under load: bounded (see "Pipeline and latency"), but up to 24 + V cycles
  rather than 8; V can reach the bank depth only under an event pattern that keeps avoiding
  the flagged entries while accesses go on.
* The bound costs the deferred-event stores (4,470 flop bits on Edge-switch) and a longer S0
  path (the flag look-up before the slot selection); neither has been synthesized or timed.
* An event with an index outside its bank is not counted (asserted, never expected).
* Not in this engine: atomic snapshot of all counters at one cycle, per-queue watermarks,
  latency histograms, the capture buffer (and its counter freeze), the packet tracer. These
  are features of the observability unit in the requirements that this release does not
  build.
* Counter width: 64 bits; they wrap after 2^64 (not reachable in practice).

What was run
------------

* Verilator 5.052 ``--lint-only -Wall`` with ``lint/verilator.vlt`` and slang on the whole
  design (``ita_esw_edge`` and ``ita_esw_lab``), and on ``ita_obs`` alone for CFG_EDGE and
  (through a local wrapper) CFG_LAB; Verible's format check on every file of ``rtl/obs``:
  clean.
* Yosys with the structural script of ``make elab`` (``read_slang --ignore-assertions``,
  undriven-variable check, ``proc``, latch check, ``flatten``, ``check -assert``) on
  ``ita_obs`` alone, both configurations: clean. ``make elab`` of the whole design was not
  run.
* The project's unit test of the counter engine (``make test TB=obs``, written by another
  engineer from this chapter), both configurations, runs random, random2, carry, latency,
  err_latency and starve: 12 of 12 pass. The latency run checks cycle 8 without events and
  at most 26 cycles for the first access under full load; err_latency checks the error
  answer in cycle 1; starve checks three accesses to one bank under an event on every
  source in every cycle for longer than TA_TIMEOUT (24 cycles each).
* An adversarial variant of that bench (outside the project, not in the test suite), both
  configurations, two seeds: events chosen each cycle to avoid the flagged entries while
  accesses go on (so that the flags of a bank fill up to depth - 1), then, from the claim
  cycle, chosen to hit flagged entries; and a pattern in which an access finds its own
  entry flagged by an earlier claim (60 times per run). Worst latencies measured: 28 and 32
  (port table, Lab-min and Edge-switch), 43 and 95 (queue table), 55 (drop-reason table,
  both banks blocked in the same cycles), each within the bound of "Pipeline and latency";
  every count exact at the end. Four faults planted one at a time in copies of the bank
  (deliberate test faults: an access not taking its entry's deferred event, the deferred
  packet not added, a claim allowed on a cycle whose event takes a deferred one, a deferral
  that sets no flag): the project's bench found the last three (counts or assertions) and
  missed the first, which only the adversarial variant reaches (by the counts and by the
  assertion on deferred events).
* Not run: formal proofs, coverage, synthesis and timing; the depth of the S0 path (flag
  look-up, slot selection, RAM address) is estimated, not timed.
